FORMAL_PROOFS += emit_top
