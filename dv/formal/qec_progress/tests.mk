FORMAL_PROOFS += qec_progress
