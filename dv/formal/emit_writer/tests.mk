FORMAL_PROOFS += emit_writer
