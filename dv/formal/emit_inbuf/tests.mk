FORMAL_PROOFS += emit_inbuf
