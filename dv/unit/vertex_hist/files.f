rtl/bht_pkg.sv
rtl/bht_event_seq.sv
rtl/bht_vertex.sv
rtl/bht_egress.sv
dv/sva/bht_vertex_chk.sv
dv/sva/bht_egress_chk.sv
dv/unit/vertex_hist/vertex_hist_tb_pkg.sv
dv/unit/vertex_hist/tb_vertex_hist.sv
