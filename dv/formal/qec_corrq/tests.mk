FORMAL_PROOFS += qec_corrq
