module bht_bin_rows
  import bht_pkg::*;
#(
    parameter int unsigned Cols = NumCols,
    parameter int unsigned Rows = NumRows
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic         [KWidth-1:0] k_field_i,
    // link, layer and z are not part of the bin
    /* verilator lint_off UNUSEDSIGNAL */
    input  sector_stub_t              stub_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output col_bin_t     [  Cols-1:0] bin_o
);

  localparam int unsigned ColBits = $clog2(Cols);
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned ProductWidth = KWidth + RadiusWidth;
  localparam int unsigned PWidth = ProductWidth - BinFracWidth;
  localparam int unsigned MultWidth = PWidth + 3;
  localparam int unsigned LowCols = (Cols < 4) ? Cols : 4;
  localparam int unsigned PhiScaledWidth = LocalPhiWidth + 4;
  localparam int unsigned Phi0Width =
      ((PWidth + ColBits > PhiScaledWidth) ? PWidth + ColBits : PhiScaledWidth) + 2;
  localparam int unsigned RowLsb = BinFracWidth;
  localparam int unsigned RowMsb = BinFracWidth + RowBits - 1;

  // the shift-and-add column offsets cover up to 32 columns
  if (Cols > 32 || (1 << ColBits) != Cols || Cols < 2) begin : g_cols_check
    $error("bht_bin_rows: Cols must be a power of two from 2 to 32");
  end
  if ((1 << RowBits) != Rows || Rows < 2) begin : g_rows_check
    $error("bht_bin_rows: Rows must be a power of two");
  end

  // m times P for m from 0 to 7, from P, 3P, 5P and 7P
  function automatic logic [MultWidth-1:0] small_multiple(
      input int unsigned m, input logic [MultWidth-1:0] p1, input logic [MultWidth-1:0] p3,
      input logic [MultWidth-1:0] p5, input logic [MultWidth-1:0] p7);
    case (m)
      1: return p1;
      2: return p1 << 1;
      3: return p3;
      4: return p1 << 2;
      5: return p5;
      6: return p3 << 1;
      7: return p7;
      default: return '0;
    endcase
  endfunction

  // stage 1: the product
  // the fraction bits of K * r are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductWidth-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PWidth-1:0] p_s1;
  logic signed [LocalPhiWidth-1:0] phi_s1;
  logic valid_s1;
  logic [Cols-1:0] range_s1;
  logic [Cols-1:0] range_d;

  assign product = ProductWidth'(k_field_i) * ProductWidth'(stub_i.radius);

  for (genvar c = 0; c < Cols; c++) begin : g_range
    logic above_low;
    logic below_high;

    if (c == Cols - 1) begin : g_last
      assign above_low = 1'b1;
    end else begin : g_low
      assign above_low = stub_i.col_lo <= ColWidth'(c);
    end

    if (c == 0) begin : g_first
      assign below_high = 1'b1;
    end else begin : g_high
      assign below_high = stub_i.col_hi >= ColWidth'(c);
    end

    assign range_d[c] = stub_i.valid && above_low && below_high;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      range_s1 <= '0;
    end else begin
      valid_s1 <= stub_i.valid;
      range_s1 <= range_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stub_i.valid) begin
      p_s1   <= product[ProductWidth-1:BinFracWidth];
      phi_s1 <= stub_i.phi;
    end
  end

  // stage 2: small multiples of P and the value before any column offset
  logic [MultWidth-1:0] p1;
  logic [MultWidth-1:0] p1_s2;
  logic [MultWidth-1:0] p3_s2;
  logic [MultWidth-1:0] p5_s2;
  logic [MultWidth-1:0] p7_s2;
  logic [Phi0Width-1:0] top_s2;
  logic valid_s2;
  logic [Cols-1:0] range_s2;

  assign p1 = MultWidth'(p_s1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
      range_s2 <= '0;
    end else begin
      valid_s2 <= valid_s1;
      range_s2 <= range_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      p1_s2  <= p1;
      p3_s2  <= (p1 << 1) + p1;
      p5_s2  <= (p1 << 2) + p1;
      p7_s2  <= (p1 << 3) - p1;
      top_s2 <= (Phi0Width'(phi_s1) << 4) + (Phi0Width'(p_s1) << ColBits);
    end
  end

  // stage 3: one base per column mod 4 and the multiples of P
  // every column subtracts its 8 (c div 4) P from one of the four bases in
  // stage 4, so no per-column offset is registered
  logic [LowCols-1:0][Phi0Width-1:0] base_s3;
  logic [MultWidth-1:0] p1_s3;
  logic [MultWidth-1:0] p3_s3;
  logic [MultWidth-1:0] p5_s3;
  logic [MultWidth-1:0] p7_s3;
  logic valid_s3;
  logic [Cols-1:0] range_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3 <= 1'b0;
      range_s3 <= '0;
    end else begin
      valid_s3 <= valid_s2;
      range_s3 <= range_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      p1_s3 <= p1_s2;
      p3_s3 <= p3_s2;
      p5_s3 <= p5_s2;
      p7_s3 <= p7_s2;
    end
  end

  for (genvar low = 0; low < LowCols; low++) begin : g_base
    logic [MultWidth-1:0] odd_multiple;

    assign odd_multiple = small_multiple(2 * low + 1, p1_s2, p3_s2, p5_s2, p7_s2);

    always_ff @(posedge clk_i) begin
      if (valid_s2) begin
        base_s3[low] <= top_s2 - Phi0Width'(odd_multiple);
      end
    end
  end

  // stage 4: phi0 per column, row and residual
  logic [Cols-1:0][RowWidth-1:0] row_s4;
  logic [Cols-1:0][ResidualWidth-1:0] residual_s4;
  logic [Cols-1:0] range_s4;
  logic [Cols-1:0] row_ok;
  logic [Cols-1:0][Phi0Width-1:0] phi0;

  for (genvar c = 0; c < Cols; c++) begin : g_bin
    localparam int unsigned High = c / LowCols;
    localparam int unsigned Low = c % LowCols;
    logic [MultWidth-1:0] high_multiple;

    assign high_multiple = small_multiple(High, p1_s3, p3_s3, p5_s3, p7_s3);
    assign phi0[c] = base_s3[Low] - (Phi0Width'(high_multiple) << 3);
    assign row_ok[c] = (phi0[c][Phi0Width-1:RowMsb] == '0) || (phi0[c][Phi0Width-1:RowMsb] == '1);

    always_ff @(posedge clk_i) begin
      if (valid_s3) begin
        row_s4[c]      <= RowWidth'({~phi0[c][RowMsb], phi0[c][RowMsb-1:RowLsb]});
        residual_s4[c] <= {~phi0[c][BinFracWidth-1], phi0[c][BinFracWidth-2:0]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_s4 <= '0;
    end else begin
      range_s4 <= range_s3 & row_ok;
    end
  end

  for (genvar c = 0; c < Cols; c++) begin : g_out
    assign bin_o[c] = '{valid: range_s4[c], row: row_s4[c], residual: residual_s4[c]};
  end

endmodule
