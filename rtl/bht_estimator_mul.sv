module bht_estimator_mul #(
    parameter int unsigned AWidth = 16,
    parameter int unsigned BWidth = 16,
    parameter int unsigned Shift = 0,
    parameter int unsigned OutWidth = AWidth + BWidth - Shift
) (
    input logic clk_i,
    input logic [2:0] en_i,

    input logic signed [AWidth-1:0] a_i,
    input logic        [BWidth-1:0] b_i,

    output logic signed [OutWidth-1:0] product_o
);

  localparam int unsigned SliceWidth = 16;
  localparam int unsigned SlicesA = (AWidth + SliceWidth - 2) / SliceWidth;
  localparam int unsigned SlicesB = (BWidth + SliceWidth - 1) / SliceWidth;
  localparam int unsigned ExtAWidth = SliceWidth * SlicesA + 1;
  localparam int unsigned ExtBWidth = SliceWidth * SlicesB;
  localparam int unsigned PartWidth = 2 * (SliceWidth + 1);
  localparam int unsigned RowWidth = PartWidth + SliceWidth * (SlicesB - 1);
  localparam int unsigned SumWidth = RowWidth + SliceWidth * (SlicesA - 1);

  logic signed [ExtAWidth-1:0]                              a_ext;
  logic        [ExtBWidth-1:0]                              b_ext;
  logic        [  SlicesA-1:0][SliceWidth:0]                a_slice;
  logic        [  SlicesB-1:0][SliceWidth:0]                b_slice;
  logic        [  SlicesA-1:0][ SlicesB-1:0][PartWidth-1:0] part_q;
  logic        [  SlicesA-1:0][RowWidth-1:0]                row_sum;
  logic        [  SlicesA-1:0][RowWidth-1:0]                row_q;
  logic signed [ SumWidth-1:0]                              total;
  logic signed [ OutWidth-1:0]                              product_q;

  // every slice is a 17-bit signed operand, only the top slice of a carries the sign
  assign a_ext = ExtAWidth'(a_i);
  assign b_ext = ExtBWidth'(b_i);

  for (genvar i = 0; i < SlicesA; i++) begin : g_a_slice
    if (i == SlicesA - 1) begin : g_top
      assign a_slice[i] = a_ext[SliceWidth*i+:SliceWidth+1];
    end else begin : g_low
      assign a_slice[i] = {1'b0, a_ext[SliceWidth*i+:SliceWidth]};
    end
  end

  for (genvar k = 0; k < SlicesB; k++) begin : g_b_slice
    assign b_slice[k] = {1'b0, b_ext[SliceWidth*k+:SliceWidth]};
  end

  // partial products
  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      for (int i = 0; i < SlicesA; i++) begin
        for (int k = 0; k < SlicesB; k++) begin
          part_q[i][k] <= PartWidth'(signed'(a_slice[i]) * signed'(b_slice[k]));
        end
      end
    end
  end

  // rows
  always_comb begin
    for (int i = 0; i < SlicesA; i++) begin
      row_sum[i] = '0;
      for (int k = 0; k < SlicesB; k++) begin
        row_sum[i] += RowWidth'(signed'(part_q[i][k])) << (SliceWidth * k);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[1]) row_q <= row_sum;
  end

  // total and shift
  always_comb begin
    total = '0;
    for (int i = 0; i < SlicesA; i++) begin
      total += SumWidth'(signed'(row_q[i])) << (SliceWidth * i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[2]) product_q <= OutWidth'(total >>> Shift);
  end

  assign product_o = product_q;

endmodule
