module bht_estimator_select
  import bht_pkg::*;
(
    input logic       clk_i,
    input logic [4:0] en_i,

    input assoc_stub_t [    NumLayers-1:0][StubsPerLayer-1:0] stubs_i,
    input logic        [ResidualWidth-1:0]                    residual_cut_i,

    output logic     [NumLayers-1:0]                    fit_mask_o,
    output logic     [NumLayers-1:0][ResidualWidth-1:0] fit_residual_o,
    output logic     [NumLayers-1:0][       ZWidth-1:0] fit_z_o,
    output stub_id_t [NumLayers-1:0]                    fit_stub_id_o
);

  localparam int unsigned LayerWidth = $clog2(NumLayers);
  localparam int unsigned SpanWidth = ResidualWidth + 1;
  localparam int unsigned GainWidth = 25;
  localparam int unsigned ProductWidth = SpanWidth + GainWidth;
  localparam int unsigned OffsetWidth = 17;
  localparam int unsigned DiffWidth = 17;
  localparam int unsigned DistWidth = DiffWidth - 1;

  // G[i][o][l] = P[i][o] (R_l - R_i), so that s (R_l - R_i) is (y_o - y_i) G[i][o][l]
  function automatic logic [NumLayers-1:0][NumLayers-1:0][NumLayers-1:0][GainWidth-1:0]
      pair_gain_table();
    logic [NumLayers-1:0][NumLayers-1:0][NumLayers-1:0][GainWidth-1:0] table_r;
    for (int inner = 0; inner < NumLayers; inner++) begin
      for (int outer = 0; outer < NumLayers; outer++) begin
        for (int layer = 0; layer < NumLayers; layer++) begin
          table_r[inner][outer][layer] = GainWidth'(int'(LayerPairRecip[inner][outer])
              * (int'(LayerRadius[layer]) - int'(LayerRadius[inner])));
        end
      end
    end
    return table_r;
  endfunction

  localparam logic [NumLayers-1:0][NumLayers-1:0][NumLayers-1:0][GainWidth-1:0] PairGain =
      pair_gain_table();

  logic        [    NumLayers-1:0]                                   single;
  logic        [    NumLayers-1:0][ResidualWidth-1:0]                single_y;
  logic        [   LayerWidth-1:0]                                   inner;
  logic        [   LayerWidth-1:0]                                   outer;
  logic signed [ResidualWidth-1:0]                                   inner_y;
  logic signed [ResidualWidth-1:0]                                   outer_y;
  assoc_stub_t [    NumLayers-1:0][StubsPerLayer-1:0]                stubs_s1;
  logic signed [ResidualWidth-1:0]                                   inner_y_s1;
  logic signed [ResidualWidth-1:0]                                   outer_y_s1;
  logic        [    NumLayers-1:0][    GainWidth-1:0]                gain_s1;

  assoc_stub_t [    NumLayers-1:0][StubsPerLayer-1:0]                stubs_s2;
  logic signed [    SpanWidth-1:0]                                   span_s2;
  logic        [    NumLayers-1:0][StubsPerLayer-1:0][SpanWidth-1:0] relative_s2;
  logic        [    NumLayers-1:0][    GainWidth-1:0]                gain_s2;

  logic signed [ ProductWidth-1:0]                                   product     [NumLayers];
  assoc_stub_t [    NumLayers-1:0][StubsPerLayer-1:0]                stubs_s3;
  logic        [    NumLayers-1:0][  OffsetWidth-1:0]                offset_s3;
  logic        [    NumLayers-1:0][StubsPerLayer-1:0][SpanWidth-1:0] relative_s3;

  assoc_stub_t [    NumLayers-1:0][StubsPerLayer-1:0]                stubs_s4;
  logic        [    NumLayers-1:0][StubsPerLayer-1:0][DistWidth-1:0] dist_s4;

  logic        [    NumLayers-1:0]                                   second;
  logic        [    NumLayers-1:0][    DistWidth-1:0]                dist_best;
  logic        [    NumLayers-1:0]                                   keep;
  assoc_stub_t [    NumLayers-1:0]                                   best;
  logic        [    NumLayers-1:0]                                   mask_s5;
  logic        [    NumLayers-1:0][ResidualWidth-1:0]                residual_s5;
  logic        [    NumLayers-1:0][       ZWidth-1:0]                z_s5;
  stub_id_t    [    NumLayers-1:0]                                   stub_id_s5;

  // single-stub layers, the innermost and the outermost of them
  always_comb begin
    inner = '0;
    outer = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      single[layer]   = stubs_i[layer][0].valid ^ stubs_i[layer][1].valid;
      single_y[layer] = '0;
      if (single[layer]) begin
        single_y[layer] = stubs_i[layer][0].valid ? stubs_i[layer][0].residual
            : stubs_i[layer][1].residual;
      end
    end
    for (int layer = NumLayers - 1; layer >= 0; layer--) begin
      if (single[layer]) inner = LayerWidth'(layer);
    end
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (single[layer]) outer = LayerWidth'(layer);
    end
  end

  // With one single layer, inner equals outer and the span is zero. With none, layer 0 is
  // selected and its masked residual is zero, so every estimate is zero.
  assign inner_y = signed'(single_y[inner]);
  assign outer_y = signed'(single_y[outer]);

  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      stubs_s1   <= stubs_i;
      inner_y_s1 <= inner_y;
      outer_y_s1 <= outer_y;
      gain_s1    <= PairGain[inner][outer];
    end
  end

  // y_o - y_i, and y - y_i of every stub
  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      stubs_s2 <= stubs_s1;
      span_s2  <= SpanWidth'(outer_y_s1) - SpanWidth'(inner_y_s1);
      gain_s2  <= gain_s1;
      for (int layer = 0; layer < NumLayers; layer++) begin
        for (int slot = 0; slot < StubsPerLayer; slot++) begin
          relative_s2[layer][slot] <= SpanWidth'(signed'(stubs_s1[layer][slot].residual))
              - SpanWidth'(inner_y_s1);
        end
      end
    end
  end

  // first estimate m_l = y_i + offset_l, kept as the offset and y - y_i
  always_comb begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      product[layer] = span_s2 * signed'(gain_s2[layer]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[2]) begin
      stubs_s3    <= stubs_s2;
      relative_s3 <= relative_s2;
      for (int layer = 0; layer < NumLayers; layer++) begin
        offset_s3[layer] <= OffsetWidth'(product[layer] >>> RecipShift);
      end
    end
  end

  // distance |y - m_l| of every stub
  function automatic logic [DistWidth-1:0] abs_diff(logic signed [SpanWidth-1:0] relative,
                                                    logic signed [OffsetWidth-1:0] offset);
    logic signed [DiffWidth-1:0] up;
    logic signed [DiffWidth-1:0] down;
    up   = DiffWidth'(relative) - DiffWidth'(offset);
    down = DiffWidth'(offset) - DiffWidth'(relative);
    return DistWidth'(up[DiffWidth-1] ? down : up);
  endfunction

  always_ff @(posedge clk_i) begin
    if (en_i[3]) begin
      stubs_s4 <= stubs_s3;
      for (int layer = 0; layer < NumLayers; layer++) begin
        for (int slot = 0; slot < StubsPerLayer; slot++) begin
          dist_s4[layer][slot] <= abs_diff(relative_s3[layer][slot], offset_s3[layer]);
        end
      end
    end
  end

  // best stub per layer, slot 0 on a tie, and the residual cut
  always_comb begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      second[layer] = stubs_s4[layer][1].valid
          && (!stubs_s4[layer][0].valid || dist_s4[layer][1] < dist_s4[layer][0]);
      dist_best[layer] = second[layer] ? dist_s4[layer][1] : dist_s4[layer][0];
      best[layer] = second[layer] ? stubs_s4[layer][1] : stubs_s4[layer][0];
      keep[layer] = (stubs_s4[layer][0].valid || stubs_s4[layer][1].valid)
          && dist_best[layer] <= DistWidth'(residual_cut_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[4]) begin
      mask_s5 <= keep;
      for (int layer = 0; layer < NumLayers; layer++) begin
        residual_s5[layer] <= keep[layer] ? best[layer].residual : '0;
        z_s5[layer]        <= keep[layer] ? best[layer].z : '0;
        stub_id_s5[layer]  <= keep[layer] ? best[layer].id : '0;
      end
    end
  end

  assign fit_mask_o     = mask_s5;
  assign fit_residual_o = residual_s5;
  assign fit_z_o        = z_s5;
  assign fit_stub_id_o  = stub_id_s5;

endmodule
