[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D BHT_STUBS_PER_FRAME=6 -D BHT_SKEW_BUDGET=4 -D BHT_SECTOR_FIFO_DEPTH=44 -D BHT_NUM_COLS=8 -D BHT_NUM_ROWS=8 -D BHT_NUM_CANDS=4 -D BHT_NUM_VERTEX_BINS=32 bht_pkg.sv bht_event_seq.sv bht_merge_rank.sv rank_top.sv --top rank_top
prep -top rank_top
flatten
opt -full
opt_clean
setundef -zero -undriven

[files]
../../rtl/bht_pkg.sv
../../rtl/bht_event_seq.sv
../../rtl/bht_merge_rank.sv
rank_top.sv
