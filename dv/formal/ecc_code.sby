[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL bht_pkg.sv bht_ecc_encode.sv bht_ecc_decode.sv ecc_top.sv --top ecc_top
prep -top ecc_top
flatten
opt_clean

[files]
../../rtl/bht_pkg.sv
../../rtl/bht_ecc_encode.sv
../../rtl/bht_ecc_decode.sv
ecc_top.sv
