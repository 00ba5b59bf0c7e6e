FORMAL_PROOFS += emit_progress
