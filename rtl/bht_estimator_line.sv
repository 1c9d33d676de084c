module bht_estimator_line
  import bht_pkg::*;
(
    input logic       clk_i,
    input logic [3:0] en_i,

    input logic [LayerIdWidth-1:0] inner_i,
    input logic [LayerIdWidth-1:0] outer_i,
    input logic [ResidualWidth-1:0] inner_y_i,
    input logic [ResidualWidth-1:0] outer_y_i,
    input logic [NumLayers-1:0][StubsPerLayer-1:0][ResidualWidth:0] relative_i,
    input logic [NumLayers-1:0][StubsPerLayer-1:0] valid_i,
    input logic [ResidualWidth-1:0] residual_cut_i,

    output logic [NumLayers-1:0]                  second_o,
    output logic [NumLayers-1:0]                  keep_o,
    output logic [NumLayers-1:0][ResidualWidth:0] cost_o
);

  localparam int unsigned SpanWidth = ResidualWidth + 1;
  localparam int unsigned GainWidth = 22;
  localparam int unsigned GainScale = 3;
  localparam int unsigned ProductWidth = SpanWidth + GainWidth;
  localparam int unsigned OffsetWidth = 17;
  localparam int unsigned DiffWidth = 17;
  localparam int unsigned DistWidth = ResidualWidth + 1;

  // G[i][o][l] = P[i][o] (R_l - R_i), so that s (R_l - R_i) is (y_o - y_i) G[i][o][l]
  function automatic longint pair_gain(int inner, int outer, int layer);
    return longint'(LayerPairRecip[inner][outer])
        * (longint'(LayerRadius[layer]) - longint'(LayerRadius[inner]));
  endfunction

  function automatic bit pair_gain_fits();
    longint limit = longint'(1) << (GainWidth + GainScale - 1);
    for (int inner = 0; inner < NumLayers; inner++) begin
      for (int outer = 0; outer < NumLayers; outer++) begin
        for (int layer = 0; layer < NumLayers; layer++) begin
          longint gain = pair_gain(inner, outer, layer);
          if (gain % (1 << GainScale) != 0 || gain >= limit || gain < -limit) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Every radius difference is a multiple of 40, so the table holds G / 8 and the product is
  // shifted three places less. The table is indexed by layer first, so that synthesis makes one
  // small ROM per layer. Indexed by the inner layer first, it would give two ROMs of 8 x 1,078
  // bits, past the layout flow's limit of 4,096 bits per memory.
  function automatic logic [NumLayers-1:0][NumLayers-1:0][NumLayers-1:0][GainWidth-1:0]
      pair_gain_table();
    logic [NumLayers-1:0][NumLayers-1:0][NumLayers-1:0][GainWidth-1:0] table_r;
    for (int layer = 0; layer < NumLayers; layer++) begin
      for (int inner = 0; inner < NumLayers; inner++) begin
        for (int outer = 0; outer < NumLayers; outer++) begin
          table_r[layer][inner][outer] = GainWidth'(pair_gain(inner, outer, layer) >>> GainScale);
        end
      end
    end
    return table_r;
  endfunction

  if (!pair_gain_fits()) begin : g_gain_check
    $error("the pair gains are not multiples of 8 within the gain width");
  end

  localparam logic [NumLayers-1:0][NumLayers-1:0][NumLayers-1:0][GainWidth-1:0] PairGain =
      pair_gain_table();

  logic [LayerIdWidth-1:0] inner_s2;
  logic [LayerIdWidth-1:0] outer_s2;
  logic [SpanWidth-1:0] span_s2;
  logic [NumLayers-1:0][GainWidth-1:0] gain;
  logic signed [ProductWidth-1:0] product[NumLayers];
  logic [NumLayers-1:0][OffsetWidth-1:0] offset_s3;
  logic [NumLayers-1:0][StubsPerLayer-1:0][DistWidth-1:0] dist_s4;
  logic [NumLayers-1:0] second;
  logic [NumLayers-1:0] keep;
  logic [NumLayers-1:0][DistWidth-1:0] cost;
  logic [NumLayers-1:0] second_s5;
  logic [NumLayers-1:0] keep_s5;
  logic [NumLayers-1:0][DistWidth-1:0] cost_s5;

  // The layer numbers of the ends are registered here, beside the span, so that the gain
  // lookup and the product start from flops of this module.
  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      inner_s2 <= inner_i;
      outer_s2 <= outer_i;
      span_s2  <= SpanWidth'(signed'(outer_y_i)) - SpanWidth'(signed'(inner_y_i));
    end
  end

  // first estimates m_l = y_i + offset_l, kept as the offsets
  // The gains are looked up in front of the multiplier instead of being registered, which trades
  // the register of the seven gains for a few gate delays in the stage.
  always_comb begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      gain[layer]    = PairGain[layer][inner_s2][outer_s2];
      product[layer] = signed'(span_s2) * signed'(gain[layer]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        offset_s3[layer] <= OffsetWidth'(product[layer] >>> (RecipShift - GainScale));
      end
    end
  end

  // Distance |y - m_l| of every stub to the line, saturated at 4096. The cut is at most 4095,
  // so a saturated distance is never kept and still loses every comparison that matters.
  function automatic logic [DistWidth-1:0] abs_diff(logic signed [SpanWidth-1:0] relative,
                                                    logic signed [OffsetWidth-1:0] offset);
    logic signed [DiffWidth-1:0] up;
    logic signed [DiffWidth-1:0] down;
    logic [DiffWidth-1:0] magnitude;
    up        = DiffWidth'(relative) - DiffWidth'(offset);
    down      = DiffWidth'(offset) - DiffWidth'(relative);
    magnitude = up[DiffWidth-1] ? down : up;
    if (magnitude[DiffWidth-1:DistWidth-1] != '0) return DistWidth'(1 << (DistWidth - 1));
    return magnitude[DistWidth-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (en_i[2]) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        for (int slot = 0; slot < StubsPerLayer; slot++) begin
          dist_s4[layer][slot] <= abs_diff(relative_i[layer][slot], offset_s3[layer]);
        end
      end
    end
  end

  // Best stub per layer (slot 0 on a tie), the residual cut and the clipped distance. The cut
  // is tested on both stubs in parallel with their comparison, because the nearer one passes
  // whenever either does. An empty layer costs residual_cut + 1 on every line, which leaves
  // the differences between the lines unchanged.
  always_comb begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      second[layer] = valid_i[layer][1] && (!valid_i[layer][0]
          || dist_s4[layer][1] < dist_s4[layer][0]);
      keep[layer] = (valid_i[layer][0] && dist_s4[layer][0] <= DistWidth'(residual_cut_i))
          || (valid_i[layer][1] && dist_s4[layer][1] <= DistWidth'(residual_cut_i));
      cost[layer] = DistWidth'(residual_cut_i) + 1'b1;
      if (keep[layer]) cost[layer] = dist_s4[layer][second[layer]];
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[3]) begin
      second_s5 <= second;
      keep_s5   <= keep;
      cost_s5   <= cost;
    end
  end

  assign second_o = second_s5;
  assign keep_o   = keep_s5;
  assign cost_o   = cost_s5;

endmodule
