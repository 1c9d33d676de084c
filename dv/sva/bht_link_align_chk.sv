module bht_link_align_chk
  import bht_pkg::*;
#(
    parameter int unsigned Links = NumLinks,
    parameter int unsigned Stubs = StubsPerFrame,
    parameter int unsigned Skew  = SkewBudget
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       timer_align_period_start_i,
    input logic                       timer_align_flush_i,
    input logic                       header_read,
    input logic                       trailer_read,
    input logic         [  Links-1:0] align_rx_pop_o,
    input logic         [  Links-1:0] align_rx_drop_o,
    input logic         [  Links-1:0] rx_align_present_i,
    input rx_word_t     [  Links-1:0] rx_align_word_i,
    input lane_slot_t   [Links/2-1:0] align_geom_lane_o,
    input logic                       align_sched_desc_valid_o,
    input event_desc_t                align_sched_desc_o,
    input align_count_t               align_reg_count_o
);

  localparam int unsigned ReadDelay = Skew + 2;
  localparam int unsigned LaneFirst = Skew + 8;
  localparam int unsigned LaneLast = LaneFirst + 2 * Stubs - 1;
  localparam int unsigned DescDelay = Skew + 2 * (Stubs + 1) + 6;

  logic [LaneLast-1:0] start_q;
  logic [  LaneLast:0] start_line;
  logic                lane_due;
  logic                odd_due;

  // period starts seen since the last flush
  assign start_line = {start_q[LaneLast-1:0], timer_align_period_start_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (timer_align_flush_i) begin
      start_q <= '0;
    end else begin
      start_q <= start_line[LaneLast-1:0];
    end
  end

  always_comb begin
    lane_due = 1'b0;
    odd_due  = 1'b0;
    for (int ofs = LaneFirst; ofs <= LaneLast; ofs++) begin
      if (start_line[ofs]) begin
        lane_due = 1'b1;
        odd_due  = ((ofs - LaneFirst) % 2) == 1;
      end
    end
  end

  // reads at fixed offsets from the period start
  assert_header_read_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_read |-> $past(
      timer_align_period_start_i, ReadDelay
  ));

  assert_trailer_read_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trailer_read |-> $past(
      timer_align_period_start_i, ReadDelay + 2 * (Stubs + 1)
  ));

  assert_desc_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) align_sched_desc_valid_o |-> $past(
      timer_align_period_start_i, DescDelay
  ));

  // counter increments are registered beside the descriptor valid and decode the
  // descriptor that the schedule takes in the same cycle
  assert_count_with_desc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      align_reg_count_o.event_done == align_sched_desc_valid_o &&
      (align_sched_desc_valid_o || (align_reg_count_o.link_error == '0 && !align_reg_count_o.resync)));

  for (genvar link = 0; link < Links; link++) begin : g_count
    for (genvar kind = 0; kind < NumErrorKinds; kind++) begin : g_kind
      assert_count_status :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          align_sched_desc_valid_o |-> align_reg_count_o.link_error[link][kind] ==
          (align_sched_desc_o.link_status[link] == link_status_e'(kind + 1)));
    end
  end

  assert_count_resync :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      align_sched_desc_valid_o |-> align_reg_count_o.resync == align_sched_desc_o.resync);

  // a header read finds either nothing or this window's header
  for (genvar link = 0; link < Links; link++) begin : g_link
    assert_header_at_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        header_read && rx_align_present_i[link] |-> rx_align_word_i[link].is_header);

    assert_pop_present :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        align_rx_pop_o[link] && !align_rx_drop_o[link] |-> rx_align_present_i[link]);
  end

  // lane slot pattern
  for (genvar pair = 0; pair < Links / 2; pair++) begin : g_pair
    assert_lane_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) align_geom_lane_o[pair].slot == lane_due);

    assert_lane_valid_in_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        align_geom_lane_o[pair].valid |-> align_geom_lane_o[pair].slot);

    assert_lane_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        align_geom_lane_o[pair].slot |->
        align_geom_lane_o[pair].link == LinkIdWidth'(2 * pair + int'(odd_due)));
  end

  assert_lanes_idle_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timer_align_flush_i |=> align_geom_lane_o == '0);

endmodule

bind bht_link_align bht_link_align_chk #(
    .Links(Links),
    .Stubs(Stubs),
    .Skew (Skew)
) u_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .timer_align_period_start_i(timer_align_period_start_i),
    .timer_align_flush_i       (timer_align_flush_i),
    .header_read               (header_read),
    .trailer_read              (trailer_read),
    .align_rx_pop_o            (align_rx_pop_o),
    .align_rx_drop_o           (align_rx_drop_o),
    .rx_align_present_i        (rx_align_present_i),
    .rx_align_word_i           (rx_align_word_i),
    .align_geom_lane_o         (align_geom_lane_o),
    .align_sched_desc_valid_o  (align_sched_desc_valid_o),
    .align_sched_desc_o        (align_sched_desc_o),
    .align_reg_count_o         (align_reg_count_o)
);
