module bht_estimator_select
  import bht_pkg::*;
(
    input logic       clk_i,
    input logic [5:0] en_i,

    input assoc_stub_t [    NumLayers-1:0][StubsPerLayer-1:0] stubs_i,
    input logic        [ResidualWidth-1:0]                    residual_cut_i,

    output logic     [NumLayers-1:0]                    fit_mask_o,
    output logic     [NumLayers-1:0][ResidualWidth-1:0] fit_residual_o,
    output logic     [NumLayers-1:0][       ZWidth-1:0] fit_z_o,
    output stub_id_t [NumLayers-1:0]                    fit_stub_id_o
);

  localparam int unsigned LayerWidth = $clog2(NumLayers);
  localparam int unsigned LayerCountWidth = $clog2(NumLayers + 1);
  localparam int unsigned SpanWidth = ResidualWidth + 1;
  localparam int unsigned GainWidth = 22;
  localparam int unsigned GainScale = 3;
  localparam int unsigned ProductWidth = SpanWidth + GainWidth;
  localparam int unsigned OffsetWidth = 17;
  localparam int unsigned DiffWidth = 17;
  localparam int unsigned DistWidth = ResidualWidth + 1;
  localparam int unsigned CostDiffWidth = DistWidth + $clog2(NumLayers);

  // lines A, B and C, each from one of the two lowest and one of the two highest single layers
  localparam int unsigned Lines = 3;
  localparam int unsigned Ends = 2;
  localparam int unsigned LineA = 0;
  localparam int unsigned LineB = 1;
  localparam int unsigned LineC = 2;
  localparam int unsigned LineInner[Lines] = '{0, 1, 0};
  localparam int unsigned LineOuter[Lines] = '{0, 0, 1};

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

  logic [NumLayers-1:0] single;
  logic [NumLayers-1:0][ResidualWidth-1:0] single_y;
  logic [LayerCountWidth-1:0] singles;
  logic [Ends-1:0][LayerWidth-1:0] inner;
  logic [Ends-1:0][LayerWidth-1:0] outer;
  assoc_stub_t [NumLayers-1:0][StubsPerLayer-1:0] stubs_s1;
  logic [Ends-1:0][LayerWidth-1:0] inner_s1;
  logic [Ends-1:0][LayerWidth-1:0] outer_s1;
  logic [Ends-1:0][ResidualWidth-1:0] inner_y_s1;
  logic [Ends-1:0][ResidualWidth-1:0] outer_y_s1;
  logic three_lines_s1;

  assoc_stub_t [NumLayers-1:0][StubsPerLayer-1:0] stubs_s2;
  logic [Lines-1:0][SpanWidth-1:0] span_s2;
  logic [Ends-1:0][LayerWidth-1:0] inner_s2;
  logic [Ends-1:0][LayerWidth-1:0] outer_s2;
  logic [Ends-1:0][ResidualWidth-1:0] inner_y_s2;
  logic three_lines_s2;

  logic [Lines-1:0][NumLayers-1:0][GainWidth-1:0] gain;
  logic signed [ProductWidth-1:0] product[Lines][NumLayers];
  assoc_stub_t [NumLayers-1:0][StubsPerLayer-1:0] stubs_s3;
  logic [Lines-1:0][NumLayers-1:0][OffsetWidth-1:0] offset_s3;
  logic [Ends-1:0][NumLayers-1:0][StubsPerLayer-1:0][SpanWidth-1:0] relative_s3;
  logic three_lines_s3;

  assoc_stub_t [NumLayers-1:0][StubsPerLayer-1:0] stubs_s4;
  logic [Lines-1:0][NumLayers-1:0][StubsPerLayer-1:0][DistWidth-1:0] dist_s4;
  logic three_lines_s4;

  logic [Lines-1:0][NumLayers-1:0] second;
  logic [Lines-1:0][NumLayers-1:0] keep;
  logic [Lines-1:0][NumLayers-1:0][DistWidth-1:0] cost;
  assoc_stub_t [NumLayers-1:0][StubsPerLayer-1:0] stubs_s5;
  logic [Lines-1:0][NumLayers-1:0] second_s5;
  logic [Lines-1:0][NumLayers-1:0] keep_s5;
  logic [Lines-1:0][NumLayers-1:0][DistWidth-1:0] cost_s5;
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

  // single-stub layers, the two lowest and the two highest of them
  always_comb begin
    singles = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      single[layer]   = stubs_i[layer][0].valid ^ stubs_i[layer][1].valid;
      single_y[layer] = '0;
      if (single[layer]) begin
        single_y[layer] = stubs_i[layer][0].valid ? stubs_i[layer][0].residual
            : stubs_i[layer][1].residual;
      end
      singles += LayerCountWidth'(single[layer]);
    end
    inner = '0;
    outer = '0;
    for (int layer = NumLayers - 1; layer >= 0; layer--) begin
      if (single[layer]) inner = {inner[0], LayerWidth'(layer)};
    end
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (single[layer]) outer = {outer[0], LayerWidth'(layer)};
    end
  end

  // With one single layer, inner equals outer and the span is zero. With none, layer 0 is
  // selected and its masked residual is zero, so every estimate is zero. With two, lines B and
  // C are flat lines through one stub and must not be used.
  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      stubs_s1       <= stubs_i;
      inner_s1       <= inner;
      outer_s1       <= outer;
      three_lines_s1 <= singles >= LayerCountWidth'(3);
      for (int rank = 0; rank < Ends; rank++) begin
        inner_y_s1[rank] <= single_y[inner[rank]];
        outer_y_s1[rank] <= single_y[outer[rank]];
      end
    end
  end

  // y_o - y_i of every line
  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      stubs_s2       <= stubs_s1;
      inner_s2       <= inner_s1;
      outer_s2       <= outer_s1;
      inner_y_s2     <= inner_y_s1;
      three_lines_s2 <= three_lines_s1;
      for (int line = 0; line < Lines; line++) begin
        span_s2[line] <= SpanWidth'(signed'(outer_y_s1[LineOuter[line]]))
            - SpanWidth'(signed'(inner_y_s1[LineInner[line]]));
      end
    end
  end

  // first estimates m_l = y_i + offset_l, kept as the offsets and y - y_i of every stub from both
  // inner ends
  // The gains are looked up in front of the multiplier instead of being registered, which trades
  // the register of the 21 gains for a few gate delays in the stage.
  always_comb begin
    for (int line = 0; line < Lines; line++) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        gain[line][layer] = PairGain[layer][inner_s2[LineInner[line]]][outer_s2[LineOuter[line]]];
        product[line][layer] = signed'(span_s2[line]) * signed'(gain[line][layer]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[2]) begin
      stubs_s3       <= stubs_s2;
      three_lines_s3 <= three_lines_s2;
      for (int line = 0; line < Lines; line++) begin
        for (int layer = 0; layer < NumLayers; layer++) begin
          offset_s3[line][layer] <= OffsetWidth'(product[line][layer] >>> (RecipShift - GainScale));
        end
      end
      for (int rank = 0; rank < Ends; rank++) begin
        for (int layer = 0; layer < NumLayers; layer++) begin
          for (int slot = 0; slot < StubsPerLayer; slot++) begin
            relative_s3[rank][layer][slot] <=
                SpanWidth'(signed'(stubs_s2[layer][slot].residual))
                - SpanWidth'(signed'(inner_y_s2[rank]));
          end
        end
      end
    end
  end

  // Distance |y - m_l| of every stub to every line, saturated at 4096. The cut is at most 4095,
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
    if (en_i[3]) begin
      stubs_s4       <= stubs_s3;
      three_lines_s4 <= three_lines_s3;
      for (int line = 0; line < Lines; line++) begin
        for (int layer = 0; layer < NumLayers; layer++) begin
          for (int slot = 0; slot < StubsPerLayer; slot++) begin
            dist_s4[line][layer][slot] <=
                abs_diff(relative_s3[LineInner[line]][layer][slot], offset_s3[line][layer]);
          end
        end
      end
    end
  end

  // Best stub per layer (slot 0 on a tie), the residual cut and the clipped distance, for
  // every line. The cut is tested on both stubs in parallel with their comparison, because the
  // nearer one passes whenever either does. An empty layer costs residual_cut + 1 on every line,
  // which leaves the differences between the lines unchanged.
  always_comb begin
    for (int line = 0; line < Lines; line++) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        second[line][layer] = stubs_s4[layer][1].valid && (!stubs_s4[layer][0].valid
            || dist_s4[line][layer][1] < dist_s4[line][layer][0]);
        keep[line][layer] = (stubs_s4[layer][0].valid
            && dist_s4[line][layer][0] <= DistWidth'(residual_cut_i))
            || (stubs_s4[layer][1].valid && dist_s4[line][layer][1] <= DistWidth'(residual_cut_i));
        cost[line][layer] = DistWidth'(residual_cut_i) + 1'b1;
        if (keep[line][layer]) cost[line][layer] = dist_s4[line][layer][second[line][layer]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[4]) begin
      stubs_s5       <= stubs_s4;
      three_lines_s5 <= three_lines_s4;
      second_s5      <= second;
      keep_s5        <= keep;
      cost_s5        <= cost;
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

  assign b_minus_a = cost_difference(cost_s5[LineB], cost_s5[LineA]);
  assign c_minus_a = cost_difference(cost_s5[LineC], cost_s5[LineA]);
  assign c_minus_b = cost_difference(cost_s5[LineC], cost_s5[LineB]);

  // the line of the smallest sum, A before B before C on a tie
  assign use_b = three_lines_s5 && b_minus_a < 0 && c_minus_b >= 0;
  assign use_c = three_lines_s5 && c_minus_a < 0 && c_minus_b < 0;

  always_comb begin
    chosen_keep   = keep_s5[LineA];
    chosen_second = second_s5[LineA];
    if (use_b) begin
      chosen_keep   = keep_s5[LineB];
      chosen_second = second_s5[LineB];
    end
    if (use_c) begin
      chosen_keep   = keep_s5[LineC];
      chosen_second = second_s5[LineC];
    end
    for (int layer = 0; layer < NumLayers; layer++) begin
      best[layer] = chosen_second[layer] ? stubs_s5[layer][1] : stubs_s5[layer][0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[5]) begin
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
