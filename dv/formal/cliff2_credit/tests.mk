FORMAL_PROOFS += cliff2_credit
