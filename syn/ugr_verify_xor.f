-f rtl/ugr_verify.f
-f rtl/ugr_xor.f
syn/ugr_verify_xor.sv
