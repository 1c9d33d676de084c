module bht_ecc_decode
  import bht_pkg::*;
(
    input  logic [CodeWidth-1:0] code_i,
    output logic [CodeWidth-1:0] code_o,
    output logic                 corrected_o,
    output logic                 uncorrectable_o
);

  logic [ EccWidth-1:0] syndrome;
  logic [CodeWidth-1:0] flip;

  assign syndrome = code_i[CodeWidth-1:WordWidth] ^ ecc_check(code_i[WordWidth-1:0]);

  // a syndrome equal to one column names the bit in error
  always_comb begin
    for (int i = 0; i < WordWidth; i++) begin
      flip[i] = syndrome == EccColumn[i];
    end
    for (int j = 0; j < EccWidth; j++) begin
      flip[WordWidth+j] = syndrome == EccWidth'(1 << j);
    end
  end

  assign code_o = code_i ^ flip;
  assign corrected_o = |flip;
  assign uncorrectable_o = syndrome != '0 && !(|flip);

endmodule
