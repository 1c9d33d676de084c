// the assertions sample the reset that the unit uses asynchronously
// verilator lint_off SYNCASYNCNET
module bht_sector_fifo_chk #(
    parameter int unsigned Depth = 4,
    parameter int unsigned NumWrite = 1,
    parameter int unsigned NumRead = 2,
    parameter int unsigned Width = 8,
    localparam int unsigned FillWidth = $clog2(Depth + 1),
    localparam int unsigned PopWidth = $clog2(NumRead + 1),
    localparam int unsigned OffsetWidth = $clog2(NumWrite + 1)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  flush_i,
    input logic [ NumWrite-1:0]                  wr_valid_i,
    input logic [ NumWrite-1:0][      Width-1:0] wr_data_i,
    input logic [ NumWrite-1:0][OffsetWidth-1:0] wr_offset_i,
    input logic [ PopWidth-1:0]                  pop_count_i,
    input logic                                  mark_i,
    input logic                                  drop_i,
    input logic                                  keep_i,
    input logic [  NumRead-1:0][      Width-1:0] head_data_o,
    input logic [  NumRead-1:0]                  head_valid_o,
    input logic [FillWidth-1:0]                  fill_o
);

  int unsigned write_count;
  logic offsets_packed;

  always_comb begin
    write_count = 0;
    offsets_packed = 1'b1;
    for (int port = 0; port < NumWrite; port++) begin
      if (wr_valid_i[port] && 32'(wr_offset_i[port]) != write_count) offsets_packed = 1'b0;
      write_count += 32'(wr_valid_i[port]);
    end
  end

  pop_within_ports :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pop_count_i) <= NumRead);

  no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pop_count_i) <= 32'(fill_o));

  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_i || (drop_i ? kept_now : 32'(fill_o) - 32'(pop_count_i)) + write_count <= Depth);

  // the writes of a cycle take consecutive positions in port order
  writes_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offsets_packed);

  fill_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fill_o) <= Depth);

  // reference queue of every written entry, in write order, and the entries written since
  // the last mark, which a drop keeps
  localparam int unsigned ModelDepth = Depth + NumWrite;

  logic [ModelDepth-1:0][Width-1:0] model_q;
  int unsigned model_head_q;
  int unsigned model_count_q;
  int unsigned marked_count_q;
  int unsigned kept_now;

  assign kept_now = (mark_i || !keep_i) ? 0 : marked_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_head_q   <= 0;
      model_count_q  <= 0;
      marked_count_q <= 0;
    end else if (flush_i) begin
      model_head_q   <= 0;
      model_count_q  <= 0;
      marked_count_q <= 0;
    end else begin
      for (int port = 0; port < NumWrite; port++) begin
        if (wr_valid_i[port]) begin
          model_q[(model_head_q + model_count_q + 32'(wr_offset_i[port])) % ModelDepth] <=
              wr_data_i[port];
        end
      end
      if (drop_i) begin
        model_head_q  <= (model_head_q + model_count_q - kept_now) % ModelDepth;
        model_count_q <= kept_now + write_count;
      end else begin
        model_head_q  <= (model_head_q + 32'(pop_count_i)) % ModelDepth;
        model_count_q <= model_count_q - 32'(pop_count_i) + write_count;
      end
      marked_count_q <= (mark_i ? 0 : marked_count_q) + write_count;
    end
  end

  // the head registers hold exactly the oldest entries, so that nothing is lost or popped twice
  fill_matches_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fill_o) == model_count_q);

  for (genvar read = 0; read < NumRead; read++) begin : g_head
    head_valid_matches_fill :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_o[read] == (32'(fill_o) > read));

    head_is_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !head_valid_o[read] || head_data_o[read] == model_q[(model_head_q + read) % ModelDepth]);
  end

endmodule
// verilator lint_on SYNCASYNCNET

bind bht_sector_fifo bht_sector_fifo_chk #(
    .Depth   (Depth),
    .NumWrite(NumWrite),
    .NumRead (NumRead),
    .Width   (Width)
) u_chk (.*);
