# the extra link of the loop writes only past the ends of word, crc_d and crc_q,
# and those writes are dropped, so the next state of every flop and the outputs
# are compared as functions of the flops and ports, with undefined bits taken as
# zero in both copies, in the build with the histogrammer

read_slang gold/rtl/bht_pkg.sv gold/rtl/bht_egress.sv --top bht_egress -G VertexEnable=1
hierarchy -top bht_egress
proc
async2sync
setundef -zero
select -assert-min 1 t:$*dff*
expose -evert-dff t:$*dff*
opt_clean
rename bht_egress gold
design -stash gold

read_slang gate/rtl/bht_pkg.sv gate/rtl/bht_egress.sv --top bht_egress -G VertexEnable=1 -Wno-index-oob
hierarchy -top bht_egress
proc
async2sync
setundef -zero
select -assert-min 1 t:$*dff*
expose -evert-dff t:$*dff*
opt_clean
rename bht_egress gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -short
equiv_status -assert
