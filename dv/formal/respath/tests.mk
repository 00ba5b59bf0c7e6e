FORMAL_PROOFS += respath
