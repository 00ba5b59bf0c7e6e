FORMAL_PROOFS += emit_abort
