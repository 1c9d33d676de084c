rtl/bht_pkg.sv
rtl/bht_tmr_reg.sv
rtl/bht_ecc_decode.sv
rtl/bht_ram_1p.sv
rtl/bht_geom.sv
dv/sva/bht_geom_chk.sv
dv/sva/bht_tmr_reg_chk.sv
dv/sva/bht_ram_1p_chk.sv
dv/sva/bht_ecc_decode_chk.sv
dv/unit/geom/geom_tb_pkg.sv
dv/unit/geom/tb_geom.sv
