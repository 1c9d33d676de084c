module latency_top
  import bht_pkg::*;
#(
    parameter bit EstimatorEnable = 1'b1,
    parameter int unsigned Links = 3
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic        [Links-1:0]               rx_timer_header_i,
    input logic        [Links-1:0]               reg_timer_enable_i,
    input logic                                  reg_timer_relock_i,
    input event_desc_t                           align_sched_desc_i,
    input logic                                  align_sched_desc_valid_i,
    input cfg_t                                  reg_sched_cfg_i
);

  timer_schedule #(
      .EstimatorEnable(EstimatorEnable),
      .Links          (Links)
  ) u_harness (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .rx_timer_header_i       (rx_timer_header_i),
      .reg_timer_enable_i      (reg_timer_enable_i),
      .reg_timer_relock_i      (reg_timer_relock_i),
      .align_sched_desc_valid_i(align_sched_desc_valid_i),
      .align_sched_desc_i      (align_sched_desc_i),
      .reg_sched_cfg_i         (reg_sched_cfg_i),
      .rst_no                  (),
      .flush_o                 (),
      .sched_dist_in_o         (),
      .sched_dist_in_cfg_o     (),
      .sched_fill_o            (),
      .sched_fill_cfg_o        (),
      .sched_scan_o            ()
  );

  latency_within_limit :
  assert property (@(posedge clk_i) latency(EstimatorEnable) <= 320);

endmodule
