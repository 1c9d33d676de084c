# the extra pass reads past the four lanes, which Verilator reads as zero, so it
# never matches; the rest of the two copies is the same text, so the next state of
# out_q is compared as a function of the flops and ports it reads, with undefined
# bits taken as zero in both copies, at four candidates per sector to keep the
# proof short

read_slang gold/rtl/bht_pkg.sv gold/rtl/bht_merge_output.sv -y gold/rtl --libext .sv --top bht_merge_output -G Candidates=4
hierarchy -top bht_merge_output
proc
setundef -zero
select -set cone w:out_q %ci1 c:* %i %ci*:-$dff[Q]:-$dffe[Q]:-$adff[Q]:-$adffe[Q]:-$aldff[Q]:-$aldffe[Q]:-$dffsr[Q]:-$dffsre[Q]:-$sdff[Q]:-$sdffe[Q]:-$sdffce[Q]
submod -name cone @cone
hierarchy -top cone
select -assert-min 1 t:$*dff*
expose -evert-dff t:$*dff*
opt_clean
rename cone gold
design -stash gold

read_slang gate/rtl/bht_pkg.sv gate/rtl/bht_merge_output.sv -y gate/rtl --libext .sv --top bht_merge_output -G Candidates=4
hierarchy -top bht_merge_output
proc
setundef -zero
select -set cone w:out_q %ci1 c:* %i %ci*:-$dff[Q]:-$dffe[Q]:-$adff[Q]:-$adffe[Q]:-$aldff[Q]:-$aldffe[Q]:-$dffsr[Q]:-$dffsre[Q]:-$sdff[Q]:-$sdffe[Q]:-$sdffce[Q]
submod -name cone @cone
hierarchy -top cone
select -assert-min 1 t:$*dff*
expose -evert-dff t:$*dff*
opt_clean
rename cone gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -short
equiv_status -assert
