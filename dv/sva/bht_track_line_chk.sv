module bht_track_line_chk
  import bht_pkg::*;
#(
    parameter int unsigned PipeIndex = 0,
    parameter int unsigned Cands = NumCands
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  flush_i,
    input sched_t                                sched_track_i,
    input logic        [1:0]                     line_sector_rd_parity_o,
    input logic        [1:0][CandIndexWidth-1:0] line_sector_rd_cand_o,
    input track_lane_t                           line_merge_track_o,
    input logic                                  line_reg_reject_o
);

  localparam int unsigned AgeWidth = 8;
  localparam int unsigned AgeMax = 2 ** AgeWidth - 1;
  localparam int unsigned Slots = 2 * Cands;

  logic                live_q;
  logic                prev_live_q;
  logic [AgeWidth-1:0] age_q;
  logic [AgeWidth-1:0] prev_age_q;
  logic                parity_q;
  logic [AgeWidth-1:0] read_slot;
  logic                reading;
  logic                emit_now;
  logic                emit_prev;
  logic [AgeWidth-1:0] emit_slot_now;
  logic [AgeWidth-1:0] emit_slot_prev;
  logic                lane_ok;

  // run_q keeps the checks off until the checker state has seen a reset
  logic                run_q;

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
      live_q      <= 1'b0;
      prev_live_q <= 1'b0;
      age_q       <= '0;
      prev_age_q  <= '0;
      parity_q    <= 1'b0;
    end else if (flush_i) begin
      live_q      <= 1'b0;
      prev_live_q <= 1'b0;
    end else begin
      if (sched_track_i.start) begin
        live_q      <= 1'b1;
        prev_live_q <= live_q;
        age_q       <= AgeWidth'(1);
        prev_age_q  <= age_q + 1'b1;
        parity_q    <= sched_track_i.index[0];
      end else begin
        if (age_q != AgeWidth'(AgeMax)) age_q <= age_q + 1'b1;
        if (prev_age_q != AgeWidth'(AgeMax)) prev_age_q <= prev_age_q + 1'b1;
      end
    end
  end

  assign read_slot = age_q - 1'b1;
  assign reading   = live_q && age_q != '0 && age_q <= AgeWidth'(Slots);

  // candidate i of side j read at start + 2i + j + 1, from the parity of its start
  a_read_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q || flush_i)
    reading |-> line_sector_rd_cand_o[read_slot[0]] == CandIndexWidth'(read_slot >> 1)
        && line_sector_rd_parity_o[read_slot[0]] == parity_q);

  // outputs only at start + LatLine + slot
  assign emit_slot_now = age_q - AgeWidth'(LatLine);
  assign emit_slot_prev = prev_age_q - AgeWidth'(LatLine);
  assign emit_now = live_q && age_q >= AgeWidth'(LatLine) && age_q < AgeWidth'(LatLine + Slots);
  assign emit_prev = prev_live_q && prev_age_q >= AgeWidth'(LatLine)
      && prev_age_q < AgeWidth'(LatLine + Slots);
  assign lane_ok = emit_now
      ? line_merge_track_o.sector == 3'(2 * PipeIndex + emit_slot_now[0])
          && line_merge_track_o.cand == CandIndexWidth'(emit_slot_now >> 1)
      : line_merge_track_o.sector == 3'(2 * PipeIndex + emit_slot_prev[0])
          && line_merge_track_o.cand == CandIndexWidth'(emit_slot_prev >> 1);

  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
    line_merge_track_o.track.valid |-> (emit_now || emit_prev) && lane_ok);

  a_reject_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
    line_reg_reject_o |-> (emit_now || emit_prev) && lane_ok && !line_merge_track_o.track.valid);

  // control outputs known from reset
  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q) !$isunknown(
      {
        line_merge_track_o.track.valid,
        line_reg_reject_o,
        line_sector_rd_parity_o,
        line_sector_rd_cand_o
      }
  ));

endmodule

bind bht_track_line bht_track_line_chk #(
    .PipeIndex(PipeIndex),
    .Cands    (Cands)
) u_chk (.*);
