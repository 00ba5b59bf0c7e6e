FORMAL_PROOFS += emit_opq
