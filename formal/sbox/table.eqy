[gold]
read_slang mz_sbox_figure.sv
prep -top mz_sbox_figure
rename mz_sbox_figure sbox

[gate]
read_slang ../../syn/sbox/mz_aes_sbox_table.sv
prep -top mz_aes_sbox_table
rename mz_aes_sbox_table sbox

[strategy sat]
use sat
depth 1
