FORMAL_PROOFS += emit_cz
