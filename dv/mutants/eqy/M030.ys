# the extra pass writes past the four lanes of read_body_s1 and is dropped; the
# rest of the two copies is the same text, so the next state of read_body_s1 is
# compared as a function of the flops and ports it reads, with undefined bits taken
# as zero in both copies

read_slang gold/rtl/bht_pkg.sv gold/rtl/bht_merge_intake.sv -y gold/rtl --libext .sv --top bht_merge_intake
hierarchy -top bht_merge_intake
proc
setundef -zero
select -set cone w:read_body_s1 %ci1 c:* %i %ci*:-$dff[Q]:-$dffe[Q]:-$adff[Q]:-$adffe[Q]:-$aldff[Q]:-$aldffe[Q]:-$dffsr[Q]:-$dffsre[Q]:-$sdff[Q]:-$sdffe[Q]:-$sdffce[Q]
submod -name cone @cone
hierarchy -top cone
select -assert-min 1 t:$*dff*
expose -evert-dff t:$*dff*
opt_clean
rename cone gold
design -stash gold

read_slang gate/rtl/bht_pkg.sv gate/rtl/bht_merge_intake.sv -y gate/rtl --libext .sv --top bht_merge_intake
hierarchy -top bht_merge_intake
proc
setundef -zero
select -set cone w:read_body_s1 %ci1 c:* %i %ci*:-$dff[Q]:-$dffe[Q]:-$adff[Q]:-$adffe[Q]:-$aldff[Q]:-$aldffe[Q]:-$dffsr[Q]:-$dffsre[Q]:-$sdff[Q]:-$sdffe[Q]:-$sdffce[Q]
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
