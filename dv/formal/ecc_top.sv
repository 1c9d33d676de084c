module ecc_top
  import bht_pkg::*;
#(
    localparam int unsigned BitWidth = $clog2(CodeWidth)
) (
    input logic [WordWidth-1:0] entry_i,
    input logic [ BitWidth-1:0] first_i,
    input logic [ BitWidth-1:0] second_i
);

  // columns of the data bits as the specification lists them
  function automatic logic [WordWidth-1:0][EccWidth-1:0] spec_columns();
    logic [WordWidth-1:0][EccWidth-1:0] columns;
    logic [7:0][EccWidth-1:0] weight_five;
    int unsigned bit_index;
    weight_five = {8'h57, 8'h4F, 8'h3E, 8'h3D, 8'h3B, 8'h37, 8'h2F, 8'h1F};
    columns = '0;
    bit_index = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        columns[bit_index] = EccWidth'(value);
        bit_index++;
      end
    end
    for (int i = 0; i < 8; i++) begin
      columns[bit_index+i] = weight_five[i];
    end
    return columns;
  endfunction

  localparam logic [WordWidth-1:0][EccWidth-1:0] SpecColumn = spec_columns();

  logic [EccWidth-1:0] spec_check;

  always_comb begin
    spec_check = '0;
    for (int i = 0; i < WordWidth; i++) begin
      if (entry_i[i]) spec_check ^= SpecColumn[i];
    end
  end

  // two distinct bits of the 72
  logic [CodeWidth-1:0] first_flip;
  logic [CodeWidth-1:0] second_flip;

  assign first_flip  = CodeWidth'(1) << first_i;
  assign second_flip = CodeWidth'(1) << second_i;

  always_comb begin
    flips_in_word : assume (32'(first_i) < CodeWidth && 32'(second_i) < CodeWidth);
    flips_distinct : assume (first_i != second_i);
  end

  // the stored word, and its reads with no, one and two bits inverted
  logic [CodeWidth-1:0] code;
  logic [CodeWidth-1:0] clean_code;
  logic [CodeWidth-1:0] single_code;
  logic [CodeWidth-1:0] double_code;
  logic clean_corrected;
  logic single_corrected;
  logic double_corrected;
  logic clean_uncorrectable;
  logic single_uncorrectable;
  logic double_uncorrectable;

  bht_ecc_encode u_encode (
      .data_i(entry_i),
      .code_o(code)
  );

  bht_ecc_decode u_clean (
      .code_i         (code),
      .code_o         (clean_code),
      .corrected_o    (clean_corrected),
      .uncorrectable_o(clean_uncorrectable)
  );

  bht_ecc_decode u_single (
      .code_i         (code ^ first_flip),
      .code_o         (single_code),
      .corrected_o    (single_corrected),
      .uncorrectable_o(single_uncorrectable)
  );

  bht_ecc_decode u_double (
      .code_i         (code ^ first_flip ^ second_flip),
      .code_o         (double_code),
      .corrected_o    (double_corrected),
      .uncorrectable_o(double_uncorrectable)
  );

  always_comb begin
    encode_matches_columns : assert (code == {spec_check, entry_i});
    clean_unchanged : assert (clean_code == code && !clean_corrected && !clean_uncorrectable);
    single_corrected_in_place :
    assert (single_code == code && single_corrected && !single_uncorrectable);
    double_detected : assert (double_uncorrectable && !double_corrected);
  end

endmodule
