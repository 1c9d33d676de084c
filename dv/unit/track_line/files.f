rtl/bht_pkg.sv
rtl/bht_event_seq.sv
rtl/bht_track_line.sv
dv/sva/bht_track_line_chk.sv
dv/unit/track_line/track_line_tb_pkg.sv
dv/unit/track_line/tb_track_line.sv
