# the loop writes only vote_layer_q, and the rest of the two copies is the same
# text, so the flops of vote_layer_q are compared with their input cone up to the
# other flops and the ports
# the extra pass writes outside the array and is dropped

[gold]
read_slang gold/rtl/bht_pkg.sv gold/rtl/bht_accumulator.sv -y gold/rtl --libext .sv --top bht_accumulator
hierarchy -top bht_accumulator
proc
select -set cone w:vote_layer_q %ci1 c:* %i %ci*:-$dff[Q]:-$dffe[Q]:-$adff[Q]:-$adffe[Q]:-$aldff[Q]:-$aldffe[Q]:-$dffsr[Q]:-$dffsre[Q]:-$sdff[Q]:-$sdffe[Q]:-$sdffce[Q]
submod -name cone @cone
hierarchy -top cone
select -assert-min 1 t:$*dff*

[gate]
read_slang gate/rtl/bht_pkg.sv gate/rtl/bht_accumulator.sv -y gate/rtl --libext .sv --top bht_accumulator
hierarchy -top bht_accumulator
proc
select -set cone w:vote_layer_q %ci1 c:* %i %ci*:-$dff[Q]:-$dffe[Q]:-$adff[Q]:-$adffe[Q]:-$aldff[Q]:-$aldffe[Q]:-$dffsr[Q]:-$dffsre[Q]:-$sdff[Q]:-$sdffe[Q]:-$sdffce[Q]
submod -name cone @cone
hierarchy -top cone
select -assert-min 1 t:$*dff*

[strategy sat]
use sat
depth 2
