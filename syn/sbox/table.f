syn/sbox/mz_aes_sbox_table.sv
syn/sbox/mz_sbox_stage_table.sv
