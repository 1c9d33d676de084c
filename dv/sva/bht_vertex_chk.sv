module bht_vertex_chk
  import bht_pkg::*;
#(
    parameter int unsigned Lanes = bht_pkg::NumOutLinks,
    parameter int unsigned Bins = bht_pkg::NumVertexBins,
    parameter int unsigned FillCycles = bht_pkg::MaxTracks / bht_pkg::NumOutLinks,
    localparam int unsigned BinBits = $clog2(Bins),
    localparam int unsigned BinValueWidth = 16,
    localparam int unsigned WindowSumWidth = BinValueWidth + 2,
    localparam int unsigned ChunkQuads = Bins / 8,
    localparam int unsigned SearchStages = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // only the start bit and the vertex weights are checked
    // verilator lint_off UNUSEDSIGNAL
    input sched_t sched_rank_i,
    input cfg_t sched_rank_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input vertex_track_t [Lanes-1:0] merge_vertex_track_i,

    input logic fill_accept,
    input logic snap,
    input logic [Lanes-1:0] fill_valid_s1,
    input logic [Lanes-1:0][BinBits-1:0] fill_bin_s1,
    input logic [Bins-1:0][BinValueWidth-1:0] hist_q,
    input logic [ChunkQuads-1:0][WindowSumWidth+BinBits-1:0] best_s2,
    input logic [SearchStages:1] search_valid_q,
    input logic search_parity_q,
    input logic search_found_q,
    input vertex_result_t [1:0] result_q
);

  localparam int unsigned BinMax = 65535;

  logic flush_q;
  logic written_q;
  logic written_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q   <= 1'b0;
      written_q <= 1'b0;
    end else begin
      flush_q   <= flush_i;
      written_q <= search_valid_q[SearchStages] && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    written_parity_q <= search_parity_q;
  end

  // shadow histogram of the whole event, written from the interface rule
  int unsigned shadow_q[Bins];
  logic shadow_found_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_found_q <= 1'b0;
      for (int bin = 0; bin < Bins; bin++) shadow_q[bin] <= 0;
    end else if (sched_rank_i.start) begin
      shadow_found_q <= 1'b0;
      for (int bin = 0; bin < Bins; bin++) shadow_q[bin] <= 0;
    end else if (fill_accept) begin
      int unsigned next[Bins];
      int bin;
      int magnitude;
      next = shadow_q;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (merge_vertex_track_i[lane].valid) begin
          bin = (int'(merge_vertex_track_i[lane].z0) + 1024) >>> (Z0Width - BinBits);
          magnitude = int'(merge_vertex_track_i[lane].qpt);
          if (magnitude < 0) magnitude = -magnitude;
          magnitude = magnitude >> 3;
          if (magnitude > 31) magnitude = 31;
          next[bin] += int'(sched_rank_cfg_i.vertex_weight[magnitude]);
          if (next[bin] > BinMax) next[bin] = BinMax;
          shadow_found_q <= 1'b1;
        end
      end
      shadow_q <= next;
    end
  end

  logic hist_mismatch;
  logic quad_wrong;
  logic [1:0] argmax_wrong;
  int window_sum[Bins];
  int snap_sum_q[Bins];

  always_comb begin
    hist_mismatch = 1'b0;
    for (int bin = 0; bin < Bins; bin++) begin
      if (int'(hist_q[bin]) != shadow_q[bin]) hist_mismatch = 1'b1;
    end
  end

  // window sums of the shadow, kept from the snapshot until the next one
  always_comb begin
    for (int bin = 0; bin < Bins; bin++) begin
      window_sum[bin] = shadow_q[bin];
      if (bin > 0) window_sum[bin] += shadow_q[bin-1];
      if (bin < Bins - 1) window_sum[bin] += shadow_q[bin+1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (snap) snap_sum_q <= window_sum;
  end

  // each group of four bins of the half in search keeps its lowest bin of the
  // largest window sum, the lower half one cycle after the snapshot
  always_comb begin
    quad_wrong = 1'b0;
    for (int quad = 0; quad < ChunkQuads; quad++) begin
      int sum;
      int winner;
      int group;
      sum = int'(best_s2[quad][WindowSumWidth+BinBits-1:BinBits]);
      winner = int'(best_s2[quad][BinBits-1:0]);
      group = quad + (search_valid_q[2] ? ChunkQuads : 0);
      if (winner / 4 != group || sum != snap_sum_q[winner]) quad_wrong = 1'b1;
      for (int bin = 4 * group; bin < 4 * group + 4; bin++) begin
        if (snap_sum_q[bin] > sum || (bin < winner && snap_sum_q[bin] == sum)) quad_wrong = 1'b1;
      end
    end
  end

  // no window sum above the winner, and none equal to it at a lower bin; a histogram
  // of fewer bins reports the full-size bin at the centre of its own
  always_comb begin
    int winner;
    winner = int'(result_q[written_parity_q].bin) >> (VertexBinWidth - BinBits);
    argmax_wrong = '0;
    for (int bin = 0; bin < Bins; bin++) begin
      if (snap_sum_q[bin] > snap_sum_q[winner]) argmax_wrong[0] = 1'b1;
      if (bin < winner && snap_sum_q[bin] == snap_sum_q[winner]) argmax_wrong[1] = 1'b1;
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    track_in_fill_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        merge_vertex_track_i[lane].valid |-> fill_accept || flush_i || flush_q)
    else $error("%m: track on lane %0d outside the fill window", lane);
  end

  // the tracks of one bin reach the histogram merged into one lane
  for (genvar lane = 1; lane < Lanes; lane++) begin : g_merged
    for (genvar other = 0; other < lane; other++) begin : g_other
      one_lane_per_bin :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(fill_valid_s1[lane] && fill_valid_s1[other] && fill_bin_s1[lane] == fill_bin_s1[other]))
      else $error("%m: lanes %0d and %0d write the same bin", other, lane);
    end
  end

  no_fill_at_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_rank_i.start |-> fill_valid_s1 == '0)
  else $error("%m: bank cleared while a track is written");

  snapshot_after_last_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap |-> fill_valid_s1 == '0)
  else $error("%m: histogram read while a track is written");

  histogram_is_sum_of_weights :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap |-> !hist_mismatch)
  else $error("%m: histogram differs from the saturated sum of the kept tracks' weights");

  histogram_held_for_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni) search_valid_q[1] |-> !hist_mismatch)
  else $error("%m: histogram changed before the upper half was searched");

  tagged_when_track_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      search_valid_q[1] |-> search_found_q == shadow_found_q)
  else $error("%m: tag differs from the presence of a kept track");

  quad_winner_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      search_valid_q[1] || search_valid_q[2] |-> !quad_wrong)
  else $error("%m: a group of four bins does not keep its lowest bin of the largest window sum");

  vertex_is_lowest_maximum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      written_q && result_q[written_parity_q].found |-> argmax_wrong == '0)
  else $error("%m: vertex bin is not the lowest bin of the largest window sum");

  for (genvar parity = 0; parity < 2; parity++) begin : g_parity
    untagged_bin_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !result_q[parity].found |-> result_q[parity].bin == '0)
    else $error("%m: untagged result with a nonzero bin");
  end

endmodule

bind bht_vertex bht_vertex_chk #(
    .Lanes     (Lanes),
    .Bins      (Bins),
    .FillCycles(FillCycles)
) u_chk (.*);
