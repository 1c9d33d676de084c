module bht_egress_chk
  import bht_pkg::*;
#(
    parameter bit VertexEnable = 1'b0,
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
    input logic   sched_egress_table_error_i,

    input logic parity_q,
    input logic [$clog2(Slots)-1:0] egress_merge_rd_slot_o,
    input vertex_result_t [1:0] vertex_egress_result_i,
    input merge_summary_t summary,
    input logic word_header,
    input logic word_trailer,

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

  // the read slot counts beside the step, one slot per cycle from the cycle after the start
  read_slot_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      since_q >= SinceWidth'(1) && since_q <= SinceWidth'(Slots) |->
      32'(egress_merge_rd_slot_o) == 32'(since_q) - 1)
  else $error("merger read slot out of step with the frame");

  // the ranking of event N + 2 rewrites the summary entry at the end of the trailer cycle of
  // event N, so the trailer must still read the entry that the header read
  merge_summary_t header_summary_q;

  always_ff @(posedge clk_i) begin
    if (word_header) begin
      header_summary_q <= summary;
    end
  end

  summary_held_to_trailer :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      word_trailer |-> summary == header_summary_q)
  else $error("the trailer reads a summary rewritten since the header");

  // table error flag of the event, valid with the start
  logic table_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_error_q <= 1'b0;
    end else if (sched_egress_i.start) begin
      table_error_q <= sched_egress_table_error_i;
    end
  end

  // vertex fields expected from the event's result, untagged without the histogrammer
  logic expected_tagged;
  logic [VertexBinWidth-1:0] expected_bin;
  vertex_result_t vertex;

  assign vertex = vertex_egress_result_i[parity_q];
  assign expected_tagged = VertexEnable && vertex.found;
  assign expected_bin = expected_tagged ? vertex.bin : '0;

  for (genvar link = 0; link < OutLinks; link++) begin : g_link
    logic expected_primary;

    always_comb begin
      int track_bin;
      int distance;
      track_bin = (int'($signed(tx_data_o[link][27:17])) + 1024) >>> 3;
      distance  = track_bin - int'(vertex.bin);
      if (distance < 0) distance = -distance;
      expected_primary = expected_tagged && distance <= int'(vertex.window);
    end

    header_vertex :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        framing && since_q == SinceWidth'(FirstWord) |->
        tx_data_o[link][43] == expected_tagged && tx_data_o[link][42:35] == expected_bin)
    else $error("%m: header vertex fields differ from the event's vertex result");

    track_vertex_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        framing && !control_word && tx_data_o[link][63] |-> tx_data_o[link][6] == expected_primary)
    else $error("%m: vertex flag differs from the distance to the vertex bin");

    header_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        framing && since_q == SinceWidth'(FirstWord) |-> tx_data_o[link][63:60] == KindHeader)
    else $error("header kind");

    trailer_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        framing && since_q == SinceWidth'(LastWord) |-> tx_data_o[link][63:60] == KindTrailer)
    else $error("trailer kind");

    trailer_table_error :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        framing && since_q == SinceWidth'(LastWord) |->
        tx_data_o[link][63:32] == {KindTrailer, 11'b0, table_error_q, tx_data_o[link][47:40], 2'b0,
                                   tx_data_o[link][37:32]})
    else $error("%m: trailer table error or reserved bits");

    empty_slot_is_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        framing && !control_word && !tx_data_o[link][63] |-> tx_data_o[link] == '0)
    else $error("empty slot is not a null word");
  end

endmodule

bind bht_egress bht_egress_chk #(
    .VertexEnable(VertexEnable),
    .OutLinks    (OutLinks),
    .Slots       (Slots)
) u_chk (.*);
