+incdir+dv/tb
rtl/bht_pkg.sv
dv/unit/model/tb_model.sv
