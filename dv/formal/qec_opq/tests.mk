FORMAL_PROOFS += qec_opq
