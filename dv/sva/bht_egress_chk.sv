module bht_egress_chk
  import bht_pkg::*;
#(
    parameter int unsigned OutLinks = bht_pkg::NumOutLinks,
    parameter int unsigned Slots = bht_pkg::OutSlots
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // only the start bit is checked
    // verilator lint_off UNUSEDSIGNAL
    input sched_t sched_egress_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic [OutLinks-1:0]                tx_valid_o,
    input logic [OutLinks-1:0]                tx_ctrl_o,
    input logic [OutLinks-1:0][WordWidth-1:0] tx_data_o
);

  localparam int unsigned FirstWord = LatEgress;
  localparam int unsigned LastWord = LatEgress + Slots + 1;
  localparam int unsigned Idle = LastWord + 1;
  localparam int unsigned SinceWidth = $clog2(Idle + 1);

  // cycles since the last frame start, Idle when no frame runs
  logic [SinceWidth-1:0] since_q;
  logic framing;
  logic control_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= SinceWidth'(Idle);
    end else if (flush_i) begin
      since_q <= SinceWidth'(Idle);
    end else if (sched_egress_i.start) begin
      since_q <= SinceWidth'(1);
    end else if (since_q != SinceWidth'(Idle)) begin
      since_q <= since_q + 1'b1;
    end
  end

  assign framing = since_q >= SinceWidth'(FirstWord) && since_q <= SinceWidth'(LastWord);
  assign control_word = since_q == SinceWidth'(FirstWord) || since_q == SinceWidth'(LastWord);

  frame_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_valid_o == {OutLinks{framing}})
  else $error("output word outside its frame cycle");

  control_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_ctrl_o == {OutLinks{framing & control_word}})
  else $error("control word outside the header and trailer cycles");

  idle_is_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !framing |-> tx_data_o == '0)
  else $error("idle link carries data");

  start_after_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_egress_i.start |-> since_q >= SinceWidth'(LastWord))
  else $error("frame start before the previous trailer");

  for (genvar link = 0; link < OutLinks; link++) begin : g_link
    header_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        framing && since_q == SinceWidth'(FirstWord) |-> tx_data_o[link][63:60] == KindHeader)
    else $error("header kind");

    trailer_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        framing && since_q == SinceWidth'(LastWord) |-> tx_data_o[link][63:60] == KindTrailer)
    else $error("trailer kind");

    empty_slot_is_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        framing && !control_word && !tx_data_o[link][63] |-> tx_data_o[link] == '0)
    else $error("empty slot is not a null word");
  end

endmodule

bind bht_egress bht_egress_chk #(
    .OutLinks(OutLinks),
    .Slots   (Slots)
) u_chk (.*);
