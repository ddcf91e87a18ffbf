[gold]
read_slang mz_sbox_figure.sv
prep -top mz_sbox_figure
rename mz_sbox_figure sbox

[gate]
read_slang ../../rtl/aes/mz_aes_sbox.sv
prep -top mz_aes_sbox
rename mz_aes_sbox sbox

[strategy sat]
use sat
depth 1
