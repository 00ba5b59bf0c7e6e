FORMAL_PROOFS += cliff1_credit
