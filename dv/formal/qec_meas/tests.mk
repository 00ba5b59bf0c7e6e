FORMAL_PROOFS += qec_meas
