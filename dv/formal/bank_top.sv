module bank_top
  import bht_pkg::*;
#(
    parameter int unsigned Links = 2,
    parameter int unsigned Cols  = 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic         [Links-1:0] rx_timer_header_i,
    input logic         [Links-1:0] reg_timer_enable_i,
    input logic                     reg_timer_relock_i,
    input cfg_t                     reg_sched_cfg_i,
    input geom_stub_t               geom_dist_stub_i,
    input sector_stub_t [      1:0] dist_acc_pop_stub_i
);

  // event timer, schedule, the distributor's fill window and one accumulator
  logic rst_n;
  logic flush;
  sched_t sched_dist_in;
  cfg_t sched_dist_in_cfg;
  sched_t sched_fill;
  cfg_t sched_fill_cfg;
  sched_t sched_scan;
  logic pop_valid;
  logic [1:0] pop_index;

  timer_schedule #(
      .EstimatorEnable(1'b1),
      .Links          (Links)
  ) u_harness (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .rx_timer_header_i       (rx_timer_header_i),
      .reg_timer_enable_i      (reg_timer_enable_i),
      .reg_timer_relock_i      (reg_timer_relock_i),
      .align_sched_desc_valid_i(1'b0),
      .align_sched_desc_i      ('0),
      .reg_sched_cfg_i         (reg_sched_cfg_i),
      .rst_no                  (rst_n),
      .flush_o                 (flush),
      .sched_dist_in_o         (sched_dist_in),
      .sched_dist_in_cfg_o     (sched_dist_in_cfg),
      .sched_fill_o            (sched_fill),
      .sched_fill_cfg_o        (sched_fill_cfg),
      .sched_scan_o            (sched_scan)
  );

  bht_distributor #(
      .NumLanes    (1),
      .Cap         (2),
      .FifoDepth   (2),
      .IntakeCycles(StubCycles),
      .WindowCycles(Period)
  ) u_distributor (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .flush_i                (flush),
      .sched_dist_in_i        (sched_dist_in),
      .sched_dist_in_cfg_i    (sched_dist_in_cfg),
      .sched_fill_i           (sched_fill),
      .geom_dist_stub_i       (geom_dist_stub_i),
      .dist_sector_pop_valid_o(pop_valid),
      .dist_sector_pop_index_o(pop_index),
      .dist_sector_pop_addr_o (),
      .dist_sector_pop_stub_o (),
      .dist_sector_truncated_o(),
      .dist_reg_trunc_o       (),
      .dist_reg_upset_o       ()
  );

  // any stubs in the window, a superset of what the distributor pops
  bht_accumulator #(
      .Cols (Cols),
      .Rows (NumRows),
      .Lanes(2)
  ) u_accumulator (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .flush_i              (flush),
      .dist_acc_pop_valid_i (pop_valid),
      .dist_acc_pop_parity_i(pop_index[0]),
      .dist_acc_pop_stub_i  (dist_acc_pop_stub_i),
      .sched_acc_k_field_i  (sched_fill_cfg.k_field),
      .sched_scan_i         (sched_scan),
      .acc_peak_row_valid_o (),
      .acc_peak_row_parity_o(),
      .acc_peak_row_index_o (),
      .acc_peak_row_bins_o  ()
  );

  // lemmas for the induction: the window, the vote pipeline and the scan hold exactly the
  // period starts that the schedule checker's line holds at their offsets
  localparam int unsigned VoteStages = LatBin;

  logic [OfsScan+NumRows-1:1] due;
  logic [OfsScan+NumRows-1:1][1:0] due_number;

  for (genvar ofs = 1; ofs < OfsScan + NumRows; ofs++) begin : g_due
    assign due[ofs] = u_harness.u_schedule.u_chk.due_q[ofs];
    assign due_number[ofs] = u_harness.u_schedule.u_chk.due_number_q[ofs][1:0];
  end

  // the distributor decides its pops one cycle ahead of the registered pop ports
  for (genvar stage = 1; stage < OfsFill - OfsDistIn; stage++) begin : g_start
    start_line_lemma :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        u_distributor.u_pop.start_line_q[stage] == due[OfsDistIn+stage] &&
        (!due[OfsDistIn+stage] ||
         u_distributor.u_pop.index_line_q[stage] == due_number[OfsDistIn+stage]));
  end

  window_active_lemma :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      u_distributor.u_pop.u_window_seq.busy_q == |due[OfsFill+Period-2:OfsFill]);

  for (genvar cycle = 1; cycle < Period; cycle++) begin : g_window
    window_cycle_lemma :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        !due[OfsFill-1+cycle] || (32'(u_distributor.u_pop.u_window_seq.step_q) == cycle &&
        u_distributor.u_pop.window_index_q == due_number[OfsFill-1+cycle]));
  end

  pop_port_lemma :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      pop_valid == |due[OfsFill+Period-1:OfsFill]);

  for (genvar ofs = OfsFill; ofs < OfsFill + Period; ofs++) begin : g_pop
    pop_index_lemma :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        !due[ofs] || pop_index == due_number[ofs]);
  end

  for (genvar stage = 1; stage <= VoteStages + 1; stage++) begin : g_vote
    logic valid;
    logic bank;

    if (stage <= VoteStages) begin : g_pipe
      assign valid = u_accumulator.vote_valid_q[stage];
      assign bank  = u_accumulator.vote_bank_q[stage];
    end else begin : g_s5
      assign valid = u_accumulator.valid_s5;
      assign bank  = u_accumulator.bank_s5;
    end

    vote_valid_lemma :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        valid == |due[OfsFill+Period-1+stage:OfsFill+stage]);

    for (genvar ofs = OfsFill + stage; ofs < OfsFill + Period + stage; ofs++) begin : g_bank
      vote_bank_lemma :
      assert property (@(posedge clk_i) disable iff (!rst_n)
          !due[ofs] || bank == due_number[ofs][0]);
    end
  end

  hit_valid_lemma :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !(|u_accumulator.hit_s5) || u_accumulator.valid_s5);

  for (genvar bank = 0; bank < 2; bank++) begin : g_hit
    logic [OfsFill+Period+LatVote-1:OfsFill+LatVote] voting;

    for (genvar ofs = OfsFill + LatVote; ofs < OfsFill + Period + LatVote; ofs++) begin : g_ofs
      assign voting[ofs] = due[ofs] && due_number[ofs][0] == bank[0];
    end

    hit_bank_lemma :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        !(|u_accumulator.hit_s6[bank]) || |voting);
  end

  scan_active_lemma :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      u_accumulator.scan_active_q == |due[OfsScan+NumRows-1:OfsScan+1]);

  for (genvar row = 1; row < NumRows; row++) begin : g_scan
    scan_row_lemma :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        !due[OfsScan+row] || (32'(u_accumulator.scan_row_q) == row &&
                              u_accumulator.scan_bank_q == due_number[OfsScan+row][0]));
  end

endmodule
