module timer_schedule
  import bht_pkg::*;
#(
    parameter bit EstimatorEnable = 1'b1,
    parameter int unsigned Links = 2
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic        [Links-1:0] rx_timer_header_i,
    input  logic        [Links-1:0] reg_timer_enable_i,
    input  logic                    reg_timer_relock_i,
    input  logic                    align_sched_desc_valid_i,
    input  event_desc_t             align_sched_desc_i,
    input  cfg_t                    reg_sched_cfg_i,
    output logic                    rst_no,
    output logic                    flush_o,
    output sched_t                  sched_dist_in_o,
    output cfg_t                    sched_dist_in_cfg_o,
    output sched_t                  sched_fill_o,
    output cfg_t                    sched_fill_cfg_o,
    output sched_t                  sched_scan_o
);

  // reset in the first cycle, the only initial value the proofs rely on
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_n  = rst_ni && !first_q;
  assign rst_no = rst_n;

  logic period_start;
  logic flush;

  bht_event_timer #(
      .Links(Links),
      .Stubs(StubsPerFrame),
      .Skew (SkewBudget)
  ) u_timer (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .rx_timer_header_i   (rx_timer_header_i),
      .reg_timer_enable_i  (reg_timer_enable_i),
      .reg_timer_relock_i  (reg_timer_relock_i),
      .timer_period_start_o(period_start),
      .timer_window_o      (),
      .timer_read_o        (),
      .timer_read_index_o  (),
      .timer_flush_o       (flush),
      .timer_locked_o      (),
      .timer_lock_o        ()
  );

  assign flush_o = flush;

  bht_schedule #(
      .EstimatorEnable(EstimatorEnable)
  ) u_schedule (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .align_sched_period_start_i(period_start),
      .align_sched_flush_i       (flush),
      .align_sched_desc_valid_i  (align_sched_desc_valid_i),
      .align_sched_desc_i        (align_sched_desc_i),
      .reg_sched_cfg_i           (reg_sched_cfg_i),
      .geom_sched_table_drop_i   (1'b0),
      .sched_geom_o              (),
      .sched_geom_cfg_o          (),
      .sched_dist_in_o           (sched_dist_in_o),
      .sched_dist_in_cfg_o       (sched_dist_in_cfg_o),
      .sched_fill_o              (sched_fill_o),
      .sched_fill_cfg_o          (sched_fill_cfg_o),
      .sched_scan_o              (sched_scan_o),
      .sched_scan_cfg_o          (),
      .sched_assoc_o             (),
      .sched_assoc_cfg_o         (),
      .sched_assoc_desc_o        (),
      .sched_track_o             (),
      .sched_track_cfg_o         (),
      .sched_merge_o             (),
      .sched_merge_cfg_o         (),
      .sched_rank_o              (),
      .sched_rank_cfg_o          (),
      .sched_egress_o            (),
      .sched_egress_desc_o       (),
      .sched_egress_table_error_o(),
      .sched_reg_upset_o         ()
  );

  // lemmas for the induction: the schedule's live slots and the checker's line
  // follow the timer's last period start
  schedule_phase_lemma :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !(|u_schedule.live_q) || (u_timer.locked_q && u_timer.u_chk.started_q &&
                                32'(u_schedule.phase_q) == 32'(u_timer.u_chk.since_start_q)));

  for (genvar ofs = 1; ofs < Period; ofs++) begin : g_timer
    timer_start_lemma :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        !u_schedule.u_chk.due_q[ofs] || (u_timer.locked_q && u_timer.u_chk.started_q &&
                                         32'(u_timer.u_chk.since_start_q) == ofs));
  end

endmodule
