module bht_estimator_chk
  import bht_pkg::*;
#(
    parameter int unsigned PipeIndex = 0,
    parameter int unsigned Cands = NumCands
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  flush_i,
    input sched_t                                sched_track_i,
    // verilator lint_off UNUSEDSIGNAL
    // only min_layers is checked
    input cfg_t                                  sched_track_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [1:0]                     line_sector_rd_parity_o,
    input logic        [1:0][CandIndexWidth-1:0] line_sector_rd_cand_o,
    input track_lane_t                           line_merge_track_o,
    input logic                                  line_reg_reject_o
);

  localparam int unsigned AgeWidth = 8;
  localparam int unsigned AgeMax = 2 ** AgeWidth - 1;
  localparam int unsigned Slots = 2 * Cands;
  localparam int unsigned MinFitLayers = 2;

  logic                     live_q;
  logic                     prev_live_q;
  logic [AgeWidth-1:0]      age_q;
  logic [AgeWidth-1:0]      prev_age_q;
  logic                     parity_q;
  logic                     prev_parity_q;
  logic [         1:0][2:0] min_layers_q;
  logic [AgeWidth-1:0]      read_slot;
  logic                     reading;
  logic                     emit_now;
  logic                     emit_prev;
  logic [AgeWidth-1:0]      emit_slot;
  logic                     emit_parity;
  logic                     lane_ok;
  logic [         2:0]      layers;
  logic                     ids_in_mask;

  // run_q keeps the checks off until the checker state has seen a reset
  logic                     run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // two starts in flight at most, the pipeline tail overlaps the next start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= 1'b0;
      prev_live_q   <= 1'b0;
      age_q         <= '0;
      prev_age_q    <= '0;
      parity_q      <= 1'b0;
      prev_parity_q <= 1'b0;
    end else if (flush_i) begin
      live_q      <= 1'b0;
      prev_live_q <= 1'b0;
    end else begin
      if (sched_track_i.start) begin
        live_q        <= 1'b1;
        prev_live_q   <= live_q;
        age_q         <= AgeWidth'(1);
        prev_age_q    <= age_q + 1'b1;
        parity_q      <= sched_track_i.index[0];
        prev_parity_q <= parity_q;
      end else begin
        if (age_q != AgeWidth'(AgeMax)) age_q <= age_q + 1'b1;
        if (prev_age_q != AgeWidth'(AgeMax)) prev_age_q <= prev_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_track_i.start) min_layers_q[sched_track_i.index[0]] <= sched_track_cfg_i.min_layers;
  end

  assign read_slot = age_q - 1'b1;
  assign reading   = live_q && age_q != '0 && age_q <= AgeWidth'(Slots);

  // candidate i of side j read at start + 2i + j + 1, from the parity of its start
  a_read_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q || flush_i)
    reading |-> line_sector_rd_cand_o[read_slot[0]] == CandIndexWidth'(read_slot >> 1)
        && line_sector_rd_parity_o[read_slot[0]] == parity_q);

  // results only at start + LatEstimator + slot
  assign emit_now = live_q && age_q >= AgeWidth'(LatEstimator)
      && age_q < AgeWidth'(LatEstimator + Slots);
  assign emit_prev = prev_live_q && prev_age_q >= AgeWidth'(LatEstimator)
      && prev_age_q < AgeWidth'(LatEstimator + Slots);
  assign emit_slot = emit_now ? age_q - AgeWidth'(LatEstimator)
      : prev_age_q - AgeWidth'(LatEstimator);
  assign emit_parity = emit_now ? parity_q : prev_parity_q;
  assign lane_ok = line_merge_track_o.sector == 3'(2 * PipeIndex + emit_slot[0])
      && line_merge_track_o.cand == CandIndexWidth'(emit_slot >> 1);

  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
    line_merge_track_o.track.valid |-> (emit_now || emit_prev) && lane_ok);

  a_reject_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
    line_reg_reject_o |-> (emit_now || emit_prev) && lane_ok && !line_merge_track_o.track.valid);

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q) !$isunknown(
      {
        line_merge_track_o.track.valid,
        line_reg_reject_o,
        line_sector_rd_parity_o,
        line_sector_rd_cand_o
      }
  ));

  // a fitted track has enough layers, a quality within two of its count and no stray stub ids
  assign layers = popcount7(line_merge_track_o.track.mask);

  always_comb begin
    ids_in_mask = 1'b1;
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (!line_merge_track_o.track.mask[layer] && line_merge_track_o.stub_id[layer] != '0) begin
        ids_in_mask = 1'b0;
      end
    end
  end

  a_fit_layers :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
    line_merge_track_o.track.valid |-> layers >= 3'(MinFitLayers)
        && layers >= min_layers_q[emit_parity]);

  a_fit_quality :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
    line_merge_track_o.track.valid |-> line_merge_track_o.track.quality <= layers
        && 4'(line_merge_track_o.track.quality) + 4'd2 >= 4'(layers));

  a_stub_id_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
    line_merge_track_o.track.valid |-> ids_in_mask);

endmodule

bind bht_estimator bht_estimator_chk #(
    .PipeIndex(PipeIndex),
    .Cands    (Cands)
) u_chk (.*);
