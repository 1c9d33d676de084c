module bht_ecc_encode
  import bht_pkg::*;
(
    input  logic [WordWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  assign code_o = {ecc_check(data_i), data_i};

endmodule
