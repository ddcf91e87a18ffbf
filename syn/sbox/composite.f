rtl/aes/mz_aes_sbox.sv
syn/sbox/mz_sbox_stage_composite.sv
