module bht_merger_chk
  import bht_pkg::*;
#(
    parameter int unsigned Pipes = bht_pkg::NumPipes,
    parameter int unsigned Sectors = bht_pkg::NumSectors,
    parameter int unsigned Candidates = bht_pkg::NumCands,
    parameter int unsigned OutLinks = bht_pkg::NumOutLinks
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // only the start bits are checked
    // verilator lint_off UNUSEDSIGNAL
    input sched_t sched_merge_i,
    input sched_t sched_rank_i,
    // verilator lint_on UNUSEDSIGNAL
    input track_lane_t [Pipes-1:0] line_merge_track_i,
    input logic [MergeDropWidth-1:0] merge_reg_owner_drop_o,
    input logic [MergeDropWidth-1:0] merge_reg_dup_drop_o,

    input logic intake_live,
    input logic intake_busy_q,
    input logic [Pipes-1:0][$clog2(Sectors*Candidates)-1:0] lane_addr,
    input logic [Pipes-1:0] lane_take,
    input logic intake_clear,
    input logic intake_last,
    input logic dup_merge_done,
    input logic [Sectors*Candidates-1:0] dup_merge_kept,
    input logic [Sectors*Candidates-1:0] dup_merge_owner_drop,
    input logic [Sectors*Candidates-1:0] dup_merge_dup_drop,
    input logic [Sectors*Candidates-1:0] dup_has_dup,
    input logic [Sectors*Candidates-1:0] dup_beaten,
    input logic [Sectors*Candidates-1:0] dup_owned,
    input logic [Sectors*Candidates-1:0] dup_guard,
    input logic [Sectors*Candidates-1:0][QualityWidth-1:0] dup_quality,
    input logic [Pipes-1:0][Sectors*Candidates-1:0] dup_pair_s2,
    input logic [Pipes-1:0] dup_take_s2,
    input logic dup_phi_s2,
    input logic [$clog2(Candidates)-1:0] dup_cand_s2,
    input logic read_live_s1,
    input logic rank_start,
    input logic rank_busy_q,
    input logic [OutLinks-1:0] rank_valid_s2,
    input logic [OutLinks-1:0][$clog2(Sectors*Candidates)-1:0] rank_s2,
    input logic rank_parity_s2,
    input merge_summary_t [1:0] summary_q,
    input logic [1:0][Sectors*Candidates-1:0] outcome_valid_q,
    input logic [2**QualityWidth-1:0][$clog2(Sectors*Candidates+1)-1:0] rank_base_q
);

  localparam int unsigned NumTracks = Sectors * Candidates;
  localparam int unsigned AddrWidth = $clog2(NumTracks);
  localparam int unsigned CandWidth = $clog2(Candidates);

  // ranks written since the last rank start
  logic [NumTracks-1:0] taken_q;
  logic [NumTracks-1:0] taken_now;
  logic [ OutLinks-1:0] rank_clash;

  always_comb begin
    taken_now  = '0;
    rank_clash = '0;
    for (int lane = 0; lane < OutLinks; lane++) begin
      if (rank_valid_s2[lane]) begin
        rank_clash[lane] = taken_q[rank_s2[lane]] | taken_now[rank_s2[lane]];
        taken_now[rank_s2[lane]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (rank_start || flush_i) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q | taken_now;
    end
  end

  no_shared_rank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rank_clash == '0)
  else $error("two kept tracks share a rank");

  for (genvar lane = 0; lane < OutLinks; lane++) begin : g_lane
    rank_below_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rank_valid_s2[lane] |->
        8'(rank_s2[lane]) < summary_q[rank_parity_s2].event_tracks)
    else $error("rank beyond the track count");
  end

  for (genvar pipe = 0; pipe < Pipes; pipe++) begin : g_pipe
    track_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        line_merge_track_i[pipe].track.valid |-> intake_live)
    else $error("track outside the intake window");

    track_at_its_address :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        line_merge_track_i[pipe].track.valid |->
        {line_merge_track_i[pipe].sector, line_merge_track_i[pipe].cand} ==
        (AddrWidth + 4 - CandWidth)'(lane_addr[pipe]))
    else $error("track sector or candidate differs from its intake cycle");
  end

  intake_done_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_merge_i.start |-> !intake_busy_q)
  else $error("intake start while the previous intake runs");

  rank_done_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_rank_i.start |-> !rank_busy_q)
  else $error("rank start while the previous ranking runs");

  // drops are reported only by the ranking read, four entries per cycle
  drops_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(merge_reg_owner_drop_o) + int'(merge_reg_dup_drop_o) <= OutLinks)
  else $error("more drops than entries read");

  drops_only_in_rank_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (merge_reg_owner_drop_o != '0 || merge_reg_dup_drop_o != '0) |-> read_live_s1)
  else $error("drop counted outside the ranking read");

  // entries written in the current intake window
  logic [NumTracks-1:0] written_q;
  logic [NumTracks-1:0] written_now;

  always_comb begin
    written_now = '0;
    for (int pipe = 0; pipe < Pipes; pipe++) begin
      if (lane_take[pipe]) begin
        written_now[lane_addr[pipe]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (intake_clear) begin
      written_q <= written_now;
    end else begin
      written_q <= written_q | written_now;
    end
  end

  // a flush cancels the decision and the rank bases of the event in flight
  flush_writes_no_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> $stable(outcome_valid_q))
  else $error("outcome bits written in a flush cycle");

  flush_writes_no_rank_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> $stable(rank_base_q))
  else $error("rank bases written in a flush cycle");

  decision_after_last_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dup_merge_done |-> $past(intake_last, 3))
  else $error("duplicate decision without a last intake step three cycles before");

  one_outcome_per_written_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dup_merge_done |->
      (dup_merge_kept | dup_merge_owner_drop | dup_merge_dup_drop) == written_q &&
      (dup_merge_kept & dup_merge_owner_drop) == '0 &&
      (dup_merge_kept & dup_merge_dup_drop) == '0 &&
      (dup_merge_owner_drop & dup_merge_dup_drop) == '0)
  else $error("an entry outside the intake set has an outcome, or an entry has two");

  dominant_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dup_merge_done |-> (written_q & dup_has_dup & ~dup_beaten & ~dup_merge_kept) == '0)
  else $error("a track with duplicates that none of them beats is dropped");

  beaten_only_with_duplicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dup_beaten & ~dup_has_dup) == '0)
  else $error("a track is beaten but has no duplicate");

  // duplicate pairs of the current event, each recorded from its later member
  function automatic logic [AddrWidth-1:0] arrival_entry(int unsigned pipe);
    return AddrWidth'((2 * pipe + int'(dup_phi_s2)) * Candidates + int'(dup_cand_s2));
  endfunction

  logic [NumTracks-1:0][NumTracks-1:0] pair_q;
  logic [NumTracks-1:0] pair_kept_clash;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < NumTracks; entry++) begin
        pair_q[entry] <= '0;
      end
    end else if (intake_clear) begin
      for (int entry = 0; entry < NumTracks; entry++) begin
        pair_q[entry] <= '0;
      end
    end else begin
      for (int pipe = 0; pipe < Pipes; pipe++) begin
        if (dup_take_s2[pipe]) begin
          pair_q[arrival_entry(pipe)] <= pair_q[arrival_entry(pipe)] | dup_pair_s2[pipe];
        end
      end
    end
  end

  // the decision rule again, from the recorded pairs and the stored owned flags and qualities
  function automatic logic beats(int unsigned x, int unsigned y);
    if (dup_quality[x] != dup_quality[y]) return dup_quality[x] > dup_quality[y];
    if (dup_owned[x] != dup_owned[y]) return dup_owned[x];
    return x < y;
  endfunction

  logic [NumTracks-1:0] dominant;
  logic [NumTracks-1:0] partnered;
  logic [NumTracks-1:0] expected_kept;

  always_comb begin
    dominant = '0;
    partnered = '0;
    expected_kept = '0;
    pair_kept_clash = '0;
    if (dup_merge_done) begin
      for (int entry = 0; entry < NumTracks; entry++) begin
        dominant[entry] = written_q[entry];
        for (int other = 0; other < NumTracks; other++) begin
          if (pair_q[entry][other] || pair_q[other][entry]) begin
            partnered[entry] = 1'b1;
            if (beats(other, entry)) dominant[entry] = 1'b0;
          end
        end
      end
      for (int entry = 0; entry < NumTracks; entry++) begin
        expected_kept[entry] = written_q[entry] && (partnered[entry] || dup_guard[entry]);
        for (int other = 0; other < NumTracks; other++) begin
          if ((pair_q[entry][other] || pair_q[other][entry]) && dominant[other]) begin
            if (beats(other, entry)) expected_kept[entry] = 1'b0;
            if (dup_merge_kept[entry] && dup_merge_kept[other]) pair_kept_clash[entry] = 1'b1;
          end
        end
      end
    end
  end

  kept_by_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dup_merge_done |-> dup_merge_kept == expected_kept && dup_has_dup == partnered)
  else $error("kept tracks differ from the dominance rule over the recorded pairs");

  dominant_duplicate_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dup_merge_done |-> pair_kept_clash == '0)
  else $error("a dominant track and its duplicate are both kept");

  for (genvar pipe = 0; pipe < Pipes; pipe++) begin : g_pair
    for (genvar entry = 0; entry < NumTracks; entry++) begin : g_entry
      if (entry / Candidates / 2 + 1 < pipe || entry / Candidates / 2 > pipe + 1) begin : g_far
        pair_only_adjacent_eta :
        assert property (@(posedge clk_i) disable iff (!rst_ni) !dup_pair_s2[pipe][entry])
        else $error("tracks more than one eta sector apart compared as duplicates");
      end else if (entry / Candidates / 2 == pipe) begin : g_own
        pair_not_own_entry :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            dup_pair_s2[pipe][entry] |-> AddrWidth'(entry) != arrival_entry(
            pipe
        ))
        else $error("a track compared with itself");
      end
    end
  end

endmodule

bind bht_merger bht_merger_chk #(
    .Pipes     (Pipes),
    .Sectors   (Sectors),
    .Candidates(Candidates),
    .OutLinks  (OutLinks)
) u_chk (
    .intake_live    (u_intake.intake_live),
    .intake_busy_q  (u_intake.intake_busy_q),
    .lane_addr      (u_intake.lane_addr),
    .lane_take      (u_intake.lane_take),
    .intake_clear   (u_intake.intake_clear),
    .intake_last    (u_intake.intake_last),
    .dup_has_dup    (u_dup_remover.has_dup_q),
    .dup_beaten     (u_dup_remover.beaten_q),
    .dup_owned      (u_dup_remover.owned_q),
    .dup_guard      (u_dup_remover.guard_q),
    .dup_quality    (u_dup_remover.quality_q),
    .dup_pair_s2    (u_dup_remover.dup_s2),
    .dup_take_s2    (u_dup_remover.take_s2),
    .dup_phi_s2     (u_dup_remover.phi_s2),
    .dup_cand_s2    (u_dup_remover.cand_s2),
    .read_live_s1   (u_rank.read_live_s1),
    .rank_start     (u_rank.rank_start),
    .rank_busy_q    (u_rank.rank_busy_q),
    .rank_valid_s2  (u_rank.rank_valid_s2),
    .rank_s2        (u_rank.rank_s2),
    .rank_parity_s2 (u_rank.rank_parity_s2),
    .summary_q      (u_rank.summary_q),
    .outcome_valid_q(u_intake.buffer_valid_q),
    .rank_base_q    (u_intake.base_q),
    .*
);
