TESTS += intake

intake_TOP := ugr_intake_tb
intake_SEEDS := 1 2 3
