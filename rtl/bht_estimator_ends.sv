module bht_estimator_ends
  import bht_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic [3:0] en_i,

    input logic                                                read_side_i,
    input assoc_stub_t [1:0][NumLayers-1:0][StubsPerLayer-1:0] read_stubs_i,

    output logic [1:0][LayerIdWidth-1:0] inner_o,
    output logic [1:0][LayerIdWidth-1:0] outer_o,
    output logic [1:0][ResidualWidth-1:0] inner_y_o,
    output logic [1:0][ResidualWidth-1:0] outer_y_o,
    output logic [1:0][NumLayers-1:0][StubsPerLayer-1:0][ResidualWidth:0] relative_o,
    output assoc_stub_t [NumLayers-1:0][StubsPerLayer-1:0] stubs_o,
    output logic [NumLayers-1:0][StubsPerLayer-1:0] valid_o,
    output logic three_lines_o
);

  localparam int unsigned LayerWidth = LayerIdWidth;
  localparam int unsigned LayerCountWidth = $clog2(NumLayers + 1);
  localparam int unsigned SpanWidth = ResidualWidth + 1;

  localparam int unsigned Ends = 2;

  assoc_stub_t [NumLayers-1:0][StubsPerLayer-1:0] stubs;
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
  logic [Ends-1:0][ResidualWidth-1:0] inner_y_s2;
  logic three_lines_s2;

  assoc_stub_t [NumLayers-1:0][StubsPerLayer-1:0] stubs_s3;
  logic [Ends-1:0][NumLayers-1:0][StubsPerLayer-1:0][SpanWidth-1:0] relative_s3;
  logic three_lines_s3;

  assoc_stub_t [NumLayers-1:0][StubsPerLayer-1:0] stubs_s4;
  logic three_lines_s4;

  // One side flop per layer, marked keep so that synthesis does not merge the copies. A single
  // flop drives about 500 mux inputs, and abc buffers such a net as a long chain.
  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_side_layer
    logic side_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        side_q <= 1'b0;
      end else if (flush_i) begin
        side_q <= 1'b0;
      end else begin
        side_q <= read_side_i;
      end
    end

    assign stubs[layer] = read_stubs_i[side_q][layer];
  end

  // single-stub layers, the two lowest and the two highest of them
  always_comb begin
    singles = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      single[layer]   = stubs[layer][0].valid ^ stubs[layer][1].valid;
      single_y[layer] = '0;
      if (single[layer]) begin
        single_y[layer] = stubs[layer][0].valid ? stubs[layer][0].residual
            : stubs[layer][1].residual;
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
      stubs_s1       <= stubs;
      inner_s1       <= inner;
      outer_s1       <= outer;
      three_lines_s1 <= singles >= LayerCountWidth'(3);
      for (int rank = 0; rank < Ends; rank++) begin
        inner_y_s1[rank] <= single_y[inner[rank]];
        outer_y_s1[rank] <= single_y[outer[rank]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      stubs_s2       <= stubs_s1;
      inner_y_s2     <= inner_y_s1;
      three_lines_s2 <= three_lines_s1;
    end
  end

  // y - y_i of every stub from both inner ends, beside the offsets of the lines
  always_ff @(posedge clk_i) begin
    if (en_i[2]) begin
      stubs_s3       <= stubs_s2;
      three_lines_s3 <= three_lines_s2;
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

  always_ff @(posedge clk_i) begin
    if (en_i[3]) begin
      stubs_s4       <= stubs_s3;
      three_lines_s4 <= three_lines_s3;
    end
  end

  assign inner_o    = inner_s1;
  assign outer_o    = outer_s1;
  assign inner_y_o  = inner_y_s1;
  assign outer_y_o  = outer_y_s1;
  assign relative_o = relative_s3;
  assign stubs_o    = stubs_s4;

  always_comb begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      for (int slot = 0; slot < StubsPerLayer; slot++) begin
        valid_o[layer][slot] = stubs_s4[layer][slot].valid;
      end
    end
  end

  assign three_lines_o = three_lines_s4;

endmodule
