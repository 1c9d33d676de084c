module bht_ingress
  import bht_pkg::*;
#(
    parameter int unsigned Links = NumLinks,
    parameter int unsigned Stubs = StubsPerFrame,
    parameter int unsigned Skew  = SkewBudget,
    parameter int unsigned Depth = ElasticDepth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Links-1:0]                rx_valid_i,
    input logic [Links-1:0]                rx_ctrl_i,
    input logic [Links-1:0][WordWidth-1:0] rx_data_i,

    // only the link enable mask is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t reg_align_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic reg_align_relock_i,

    output lane_slot_t   [Links/2-1:0] align_geom_lane_o,
    output logic                       align_sched_period_start_o,
    output logic                       align_sched_flush_o,
    output logic                       align_sched_desc_valid_o,
    output event_desc_t                align_sched_desc_o,
    output logic                       align_reg_locked_o,
    output align_count_t               align_reg_count_o,
    output logic                       align_reg_upset_o
);

  localparam int unsigned IndexWidth = $clog2(Stubs + 2);

  logic     [     Links-1:0] rx_timer_header;
  logic     [     Links-1:0] link_enable;
  logic     [     Links-1:0] align_rx_window;
  logic     [     Links-1:0] align_rx_drop;
  logic     [     Links-1:0] align_rx_pop;
  logic     [     Links-1:0] rx_align_present;
  rx_word_t [     Links-1:0] rx_align_word;

  logic                      timer_period_start;
  logic                      timer_window;
  logic                      timer_read;
  logic     [IndexWidth-1:0] timer_read_index;
  logic                      timer_flush;
  logic                      timer_locked;
  logic                      timer_lock;
  logic                      timer_upset;
  logic                      align_upset;

  assign link_enable = reg_align_cfg_i.link_enable[Links-1:0];

  for (genvar link = 0; link < Links; link++) begin : g_rx
    bht_link_rx #(
        .Stubs(Stubs),
        .Depth(Depth)
    ) u_rx (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .rx_valid_i        (rx_valid_i[link]),
        .rx_ctrl_i         (rx_ctrl_i[link]),
        .rx_data_i         (rx_data_i[link]),
        .rx_timer_header_o (rx_timer_header[link]),
        .align_rx_window_i (align_rx_window[link]),
        .align_rx_drop_i   (align_rx_drop[link]),
        .align_rx_pop_i    (align_rx_pop[link]),
        .rx_align_present_o(rx_align_present[link]),
        .rx_align_word_o   (rx_align_word[link])
    );
  end

  bht_event_timer #(
      .Links(Links),
      .Stubs(Stubs),
      .Skew (Skew)
  ) u_timer (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rx_timer_header_i   (rx_timer_header),
      .reg_timer_enable_i  (link_enable),
      .reg_timer_relock_i  (reg_align_relock_i),
      .timer_period_start_o(timer_period_start),
      .timer_window_o      (timer_window),
      .timer_read_o        (timer_read),
      .timer_read_index_o  (timer_read_index),
      .timer_flush_o       (timer_flush),
      .timer_locked_o      (timer_locked),
      .timer_lock_o        (timer_lock),
      .timer_upset_o       (timer_upset)
  );

  bht_link_align #(
      .Links(Links),
      .Stubs(Stubs),
      .Skew (Skew)
  ) u_align (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .timer_align_period_start_i(timer_period_start),
      .timer_align_window_i      (timer_window),
      .timer_align_read_i        (timer_read),
      .timer_align_read_index_i  (timer_read_index),
      .timer_align_flush_i       (timer_flush),
      .timer_align_lock_i        (timer_lock),
      .reg_align_enable_i        (link_enable),
      .align_rx_window_o         (align_rx_window),
      .align_rx_drop_o           (align_rx_drop),
      .align_rx_pop_o            (align_rx_pop),
      .rx_align_present_i        (rx_align_present),
      .rx_align_word_i           (rx_align_word),
      .align_geom_lane_o         (align_geom_lane_o),
      .align_sched_desc_valid_o  (align_sched_desc_valid_o),
      .align_sched_desc_o        (align_sched_desc_o),
      .align_reg_count_o         (align_reg_count_o),
      .align_upset_o             (align_upset)
  );

  assign align_sched_period_start_o = timer_period_start;
  assign align_sched_flush_o = timer_flush;
  assign align_reg_locked_o = timer_locked;

  // copies that disagree, one flop as in every unit
  logic upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= 1'b0;
    end else begin
      upset_q <= timer_upset | align_upset;
    end
  end

  assign align_reg_upset_o = upset_q;

endmodule
