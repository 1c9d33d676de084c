rtl/bht_pkg.sv
rtl/bht_tmr_reg.sv
rtl/bht_link_rx.sv
rtl/bht_event_timer.sv
rtl/bht_link_align.sv
rtl/bht_ingress.sv
dv/sva/bht_link_rx_chk.sv
dv/sva/bht_event_timer_chk.sv
dv/sva/bht_link_align_chk.sv
dv/sva/bht_tmr_reg_chk.sv
dv/unit/ingress/ingress_tb_pkg.sv
dv/unit/ingress/tb_ingress.sv
