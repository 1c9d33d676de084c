module bht_estimator_choice
  import bht_pkg::*;
(
    input logic       clk_i,
    input logic [1:0] en_i,

    input assoc_stub_t [NumLayers-1:0][StubsPerLayer-1:0] stubs_i,
    input logic three_lines_i,
    input logic [2:0][NumLayers-1:0] line_second_i,
    input logic [2:0][NumLayers-1:0] line_keep_i,
    input logic [2:0][NumLayers-1:0][ResidualWidth:0] line_cost_i,

    output logic     [NumLayers-1:0]                    fit_mask_o,
    output logic     [NumLayers-1:0][ResidualWidth-1:0] fit_residual_o,
    output logic     [NumLayers-1:0][       ZWidth-1:0] fit_z_o,
    output stub_id_t [NumLayers-1:0]                    fit_stub_id_o
);

  localparam int unsigned DistWidth = ResidualWidth + 1;
  localparam int unsigned CostDiffWidth = DistWidth + $clog2(NumLayers);
  localparam int unsigned LineA = 0;
  localparam int unsigned LineB = 1;
  localparam int unsigned LineC = 2;

  assoc_stub_t [NumLayers-1:0][StubsPerLayer-1:0] stubs_s5;
  logic three_lines_s5;
  logic signed [CostDiffWidth-1:0] b_minus_a;
  logic signed [CostDiffWidth-1:0] c_minus_a;
  logic signed [CostDiffWidth-1:0] c_minus_b;
  logic use_b;
  logic use_c;
  logic [NumLayers-1:0] chosen_keep;
  logic [NumLayers-1:0] chosen_second;
  assoc_stub_t [NumLayers-1:0] best;
  logic [NumLayers-1:0] mask_s6;
  logic [NumLayers-1:0][ResidualWidth-1:0] residual_s6;
  logic [NumLayers-1:0][ZWidth-1:0] z_s6;
  stub_id_t [NumLayers-1:0] stub_id_s6;

  // the stubs wait beside the cost stage of the lines
  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      stubs_s5       <= stubs_i;
      three_lines_s5 <= three_lines_i;
    end
  end

  // differences of the cost sums, each one sum over 14 terms
  function automatic logic signed [CostDiffWidth-1:0] cost_difference(
      logic [NumLayers-1:0][DistWidth-1:0] minuend,
      logic [NumLayers-1:0][DistWidth-1:0] subtrahend);
    logic signed [CostDiffWidth-1:0] sum;
    sum = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      sum += CostDiffWidth'(minuend[layer]) - CostDiffWidth'(subtrahend[layer]);
    end
    return sum;
  endfunction

  assign b_minus_a = cost_difference(line_cost_i[LineB], line_cost_i[LineA]);
  assign c_minus_a = cost_difference(line_cost_i[LineC], line_cost_i[LineA]);
  assign c_minus_b = cost_difference(line_cost_i[LineC], line_cost_i[LineB]);

  // the line of the smallest sum, A before B before C on a tie
  assign use_b = three_lines_s5 && b_minus_a < 0 && c_minus_b >= 0;
  assign use_c = three_lines_s5 && c_minus_a < 0 && c_minus_b < 0;

  always_comb begin
    chosen_keep   = line_keep_i[LineA];
    chosen_second = line_second_i[LineA];
    if (use_b) begin
      chosen_keep   = line_keep_i[LineB];
      chosen_second = line_second_i[LineB];
    end
    if (use_c) begin
      chosen_keep   = line_keep_i[LineC];
      chosen_second = line_second_i[LineC];
    end
    for (int layer = 0; layer < NumLayers; layer++) begin
      best[layer] = chosen_second[layer] ? stubs_s5[layer][1] : stubs_s5[layer][0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      mask_s6 <= chosen_keep;
      for (int layer = 0; layer < NumLayers; layer++) begin
        residual_s6[layer] <= chosen_keep[layer] ? best[layer].residual : '0;
        z_s6[layer]        <= chosen_keep[layer] ? best[layer].z : '0;
        stub_id_s6[layer]  <= chosen_keep[layer] ? best[layer].id : '0;
      end
    end
  end

  assign fit_mask_o     = mask_s6;
  assign fit_residual_o = residual_s6;
  assign fit_z_o        = z_s6;
  assign fit_stub_id_o  = stub_id_s6;

endmodule
