FORMAL_PROOFS += qec_progress_x
