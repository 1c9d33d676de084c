module bht_estimator_select
  import bht_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic [5:0] en_i,

    input logic                                                              read_side_i,
    input assoc_stub_t [              1:0][NumLayers-1:0][StubsPerLayer-1:0] read_stubs_i,
    input logic        [ResidualWidth-1:0]                                   residual_cut_i,

    output logic     [NumLayers-1:0]                    fit_mask_o,
    output logic     [NumLayers-1:0][ResidualWidth-1:0] fit_residual_o,
    output logic     [NumLayers-1:0][       ZWidth-1:0] fit_z_o,
    output stub_id_t [NumLayers-1:0]                    fit_stub_id_o
);

  // lines A, B and C, each from one of the two lowest and one of the two highest single layers
  localparam int unsigned Lines = 3;
  localparam int unsigned Ends = 2;
  localparam int unsigned LineInner[Lines] = '{0, 1, 0};
  localparam int unsigned LineOuter[Lines] = '{0, 0, 1};

  logic [Ends-1:0][LayerIdWidth-1:0] inner_s1;
  logic [Ends-1:0][LayerIdWidth-1:0] outer_s1;
  logic [Ends-1:0][ResidualWidth-1:0] inner_y_s1;
  logic [Ends-1:0][ResidualWidth-1:0] outer_y_s1;
  logic [Ends-1:0][NumLayers-1:0][StubsPerLayer-1:0][ResidualWidth:0] relative_s3;
  assoc_stub_t [NumLayers-1:0][StubsPerLayer-1:0] stubs_s4;
  logic [NumLayers-1:0][StubsPerLayer-1:0] valid_s4;
  logic three_lines_s4;
  logic [Lines-1:0][NumLayers-1:0] line_second;
  logic [Lines-1:0][NumLayers-1:0] line_keep;
  logic [Lines-1:0][NumLayers-1:0][ResidualWidth:0] line_cost;

  // side select, line ends and stub differences
  bht_estimator_ends u_ends (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .en_i         (en_i[3:0]),
      .read_side_i  (read_side_i),
      .read_stubs_i (read_stubs_i),
      .inner_o      (inner_s1),
      .outer_o      (outer_s1),
      .inner_y_o    (inner_y_s1),
      .outer_y_o    (outer_y_s1),
      .relative_o   (relative_s3),
      .stubs_o      (stubs_s4),
      .valid_o      (valid_s4),
      .three_lines_o(three_lines_s4)
  );

  // spans, offsets, distances and costs of lines A, B and C
  for (genvar line = 0; line < Lines; line++) begin : g_line
    bht_estimator_line u_line (
        .clk_i         (clk_i),
        .en_i          (en_i[4:1]),
        .inner_i       (inner_s1[LineInner[line]]),
        .outer_i       (outer_s1[LineOuter[line]]),
        .inner_y_i     (inner_y_s1[LineInner[line]]),
        .outer_y_i     (outer_y_s1[LineOuter[line]]),
        .relative_i    (relative_s3[LineInner[line]]),
        .valid_i       (valid_s4),
        .residual_cut_i(residual_cut_i),
        .second_o      (line_second[line]),
        .keep_o        (line_keep[line]),
        .cost_o        (line_cost[line])
    );
  end

  // choice of line and the stubs it keeps
  bht_estimator_choice u_choice (
      .clk_i         (clk_i),
      .en_i          (en_i[5:4]),
      .stubs_i       (stubs_s4),
      .three_lines_i (three_lines_s4),
      .line_second_i (line_second),
      .line_keep_i   (line_keep),
      .line_cost_i   (line_cost),
      .fit_mask_o    (fit_mask_o),
      .fit_residual_o(fit_residual_o),
      .fit_z_o       (fit_z_o),
      .fit_stub_id_o (fit_stub_id_o)
  );

endmodule
