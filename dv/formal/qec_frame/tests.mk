FORMAL_PROOFS += qec_frame
