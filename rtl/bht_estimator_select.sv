module bht_estimator_select
  import bht_pkg::*;
(
    input logic       clk_i,
    input logic [3:0] en_i,

    input assoc_stub_t [    NumLayers-1:0][StubsPerLayer-1:0] stubs_i,
    input logic        [ResidualWidth-1:0]                    residual_cut_i,

    output logic     [NumLayers-1:0]                    fit_mask_o,
    output logic     [NumLayers-1:0][ResidualWidth-1:0] fit_residual_o,
    output logic     [NumLayers-1:0][       ZWidth-1:0] fit_z_o,
    output stub_id_t [NumLayers-1:0]                    fit_stub_id_o
);

  localparam int unsigned SumWidth = ResidualWidth + 3;
  localparam int unsigned CountRecipWidth = 17;
  localparam int unsigned CountRecipShift = 16;
  localparam int unsigned ProductWidth = SumWidth + CountRecipWidth + 1;
  localparam int unsigned MeanWidth = ResidualWidth + 1;
  localparam int unsigned DiffWidth = ResidualWidth + 2;
  localparam int unsigned DistWidth = ResidualWidth + 1;

  // RC[n] = round(2^16 / n), RC[0] = 0
  function automatic logic [NumLayers:0][CountRecipWidth-1:0] count_recip_table();
    logic [NumLayers:0][CountRecipWidth-1:0] table_r;
    table_r[0] = '0;
    for (int n = 1; n <= NumLayers; n++) begin
      table_r[n] = CountRecipWidth'(((2 << CountRecipShift) + n) / (2 * n));
    end
    return table_r;
  endfunction

  localparam logic [NumLayers:0][CountRecipWidth-1:0] CountRecip = count_recip_table();

  logic        [      NumLayers-1:0]                                   single;
  logic        [      NumLayers-1:0][     SumWidth-1:0]                single_residual;
  logic signed [       SumWidth-1:0]                                   single_sum;
  assoc_stub_t [      NumLayers-1:0][StubsPerLayer-1:0]                stubs_s1;
  logic signed [       SumWidth-1:0]                                   single_sum_s1;
  logic        [CountRecipWidth-1:0]                                   count_recip_s1;

  logic signed [   ProductWidth-1:0]                                   mean_product;
  assoc_stub_t [      NumLayers-1:0][StubsPerLayer-1:0]                stubs_s2;
  logic signed [      MeanWidth-1:0]                                   mean_s2;

  assoc_stub_t [      NumLayers-1:0][StubsPerLayer-1:0]                stubs_s3;
  logic        [      NumLayers-1:0][StubsPerLayer-1:0][DistWidth-1:0] dist_s3;

  logic        [      NumLayers-1:0]                                   second;
  logic        [      NumLayers-1:0][    DistWidth-1:0]                dist_best;
  logic        [      NumLayers-1:0]                                   keep;
  assoc_stub_t [      NumLayers-1:0]                                   best;
  logic        [      NumLayers-1:0]                                   mask_s4;
  logic        [      NumLayers-1:0][ResidualWidth-1:0]                residual_s4;
  logic        [      NumLayers-1:0][       ZWidth-1:0]                z_s4;
  stub_id_t    [      NumLayers-1:0]                                   stub_id_s4;

  // single-stub layers
  // The terms are masked first, so that synthesis builds one adder tree rather than seven
  // chained adds, each behind its own select.
  always_comb begin
    single_sum = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      single[layer] = stubs_i[layer][0].valid ^ stubs_i[layer][1].valid;
      single_residual[layer] = '0;
      if (single[layer]) begin
        single_residual[layer] = SumWidth'(stubs_i[layer][0].valid ? stubs_i[layer][0].residual
            : stubs_i[layer][1].residual);
      end
    end
    for (int layer = 0; layer < NumLayers; layer++) begin
      single_sum += signed'(single_residual[layer]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      stubs_s1       <= stubs_i;
      single_sum_s1  <= single_sum;
      count_recip_s1 <= CountRecip[popcount7(single)];
    end
  end

  // first estimate
  assign mean_product = single_sum_s1 * signed'({1'b0, count_recip_s1});

  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      stubs_s2 <= stubs_s1;
      mean_s2  <= MeanWidth'(mean_product >>> CountRecipShift);
    end
  end

  // distance of every stub to the estimate
  always_ff @(posedge clk_i) begin
    if (en_i[2]) begin
      stubs_s3 <= stubs_s2;
      for (int layer = 0; layer < NumLayers; layer++) begin
        for (int slot = 0; slot < StubsPerLayer; slot++) begin
          dist_s3[layer][slot] <= abs_diff(stubs_s2[layer][slot].residual, mean_s2);
        end
      end
    end
  end

  function automatic logic [DistWidth-1:0] abs_diff(logic signed [ResidualWidth-1:0] value,
                                                    logic signed [MeanWidth-1:0] mean);
    logic signed [DiffWidth-1:0] up;
    logic signed [DiffWidth-1:0] down;
    up   = DiffWidth'(value) - DiffWidth'(mean);
    down = DiffWidth'(mean) - DiffWidth'(value);
    return DistWidth'(up[DiffWidth-1] ? down : up);
  endfunction

  // best stub per layer, slot 0 on a tie, and the residual cut
  always_comb begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      second[layer] = stubs_s3[layer][1].valid
          && (!stubs_s3[layer][0].valid || dist_s3[layer][1] < dist_s3[layer][0]);
      dist_best[layer] = second[layer] ? dist_s3[layer][1] : dist_s3[layer][0];
      best[layer] = second[layer] ? stubs_s3[layer][1] : stubs_s3[layer][0];
      keep[layer] = (stubs_s3[layer][0].valid || stubs_s3[layer][1].valid)
          && dist_best[layer] <= DistWidth'(residual_cut_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[3]) begin
      mask_s4 <= keep;
      for (int layer = 0; layer < NumLayers; layer++) begin
        residual_s4[layer] <= keep[layer] ? best[layer].residual : '0;
        z_s4[layer]        <= keep[layer] ? best[layer].z : '0;
        stub_id_s4[layer]  <= keep[layer] ? best[layer].id : '0;
      end
    end
  end

  assign fit_mask_o     = mask_s4;
  assign fit_residual_o = residual_s4;
  assign fit_z_o        = z_s4;
  assign fit_stub_id_o  = stub_id_s4;

endmodule
