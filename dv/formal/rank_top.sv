module rank_top
  import bht_pkg::*;
#(
    parameter int unsigned PeriodCycles = Period,
    parameter int unsigned Sectors = NumSectors,
    parameter int unsigned Candidates = NumCands,
    parameter int unsigned OutLinks = NumOutLinks,
    localparam int unsigned NumTracks = Sectors * Candidates,
    localparam int unsigned AddrWidth = $clog2(NumTracks),
    localparam int unsigned TallyWidth = $clog2(NumTracks + 1),
    localparam int unsigned NumQuality = 2 ** QualityWidth
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    flush_i,
    input logic                                    period_start_i,
    input logic [NumQuality-1:0][  TallyWidth-1:0] intake_rank_base_i,
    input logic [TallyWidth-1:0]                   intake_rank_total_i,
    input logic [  OutLinks-1:0]                   intake_rank_valid_s1_i,
    input logic [  OutLinks-1:0][QualityWidth-1:0] intake_rank_quality_s1_i,
    input logic [ AddrWidth-1:0]                   watch_rank_i
);

  localparam int unsigned RankStepWidth = $clog2(NumTracks / OutLinks);

  // reset in the first cycle, the only initial value the proof relies on
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_n = rst_ni && !first_q;

  // schedule: intake starts at least a period apart, each ranking exactly a period later
  logic [PeriodCycles:1] line_q;
  logic [PeriodCycles:1][SchedIndexWidth-1:0] line_index_q;
  logic [SchedIndexWidth-1:0] index_q;
  logic merge_start;
  sched_t sched_merge;
  sched_t sched_rank;

  assign merge_start = period_start_i && line_q[PeriodCycles-1:1] == '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      line_q  <= '0;
      index_q <= '0;
    end else if (flush_i) begin
      line_q <= '0;
    end else begin
      line_q <= {line_q[PeriodCycles-1:1], merge_start};
      if (merge_start) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    line_index_q <= {line_index_q[PeriodCycles-1:1], index_q};
  end

  assign sched_merge = '{start: merge_start, index: index_q};
  assign sched_rank  = '{start: line_q[PeriodCycles], index: line_index_q[PeriodCycles]};

  // the ranking under proof
  logic rank_intake_live;
  merge_body_t [OutLinks-1:0] read_body;
  logic [OutLinks-1:0] rank_valid_s2;
  logic [OutLinks-1:0][AddrWidth-1:0] rank_s2;
  merge_ranked_t [OutLinks-1:0] rank_track_s2;
  logic rank_parity_s2;
  merge_summary_t [1:0] summary;

  always_comb begin
    read_body = '0;
    for (int lane = 0; lane < OutLinks; lane++) begin
      read_body[lane].quality = intake_rank_quality_s1_i[lane];
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  bht_merge_rank #(
      .Sectors   (Sectors),
      .Candidates(Candidates),
      .OutLinks  (OutLinks)
  ) u_rank (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .flush_i               (flush_i),
      .sched_merge_i         (sched_merge),
      .sched_rank_i          (sched_rank),
      .sector_merge_flags_i  ('0),
      .intake_rank_base_i    (intake_rank_base_i),
      .intake_rank_total_i   (intake_rank_total_i),
      .rank_intake_live_o    (rank_intake_live),
      .rank_intake_step_o    (),
      .rank_intake_parity_o  (),
      .intake_rank_valid_s1_i(intake_rank_valid_s1_i),
      .intake_rank_body_s1_i (read_body),
      .rank_out_valid_s2_o   (rank_valid_s2),
      .rank_out_rank_s2_o    (rank_s2),
      .rank_out_track_s2_o   (rank_track_s2),
      .rank_out_parity_s2_o  (rank_parity_s2),
      .merge_egress_summary_o(summary)
  );
  // verilator lint_on PINCONNECTEMPTY

  // intake stand-in, bases and total at the rank start and the kept entries read
  logic rank_start;
  logic rank_parity_q;
  logic read_live_q;
  logic [NumQuality-1:0][TallyWidth-1:0] first_rank_q;
  logic [NumQuality-1:0][TallyWidth-1:0] end_rank_q;
  logic [NumQuality-1:0][TallyWidth-1:0] read_count_q;
  logic [NumQuality-1:0][TallyWidth-1:0] read_count;

  assign rank_start = sched_rank.start && !flush_i;

  // entries of each level in the read stage, and ahead of each lane in that stage
  logic [NumQuality-1:0][TallyWidth-1:0] read_level_count;
  logic [  OutLinks-1:0][TallyWidth-1:0] read_ahead;

  always_comb begin
    for (int level = 0; level < NumQuality; level++) begin
      read_level_count[level] = '0;
      for (int lane = 0; lane < OutLinks; lane++) begin
        read_level_count[level] = read_level_count[level] + TallyWidth'(
            intake_rank_valid_s1_i[lane] && intake_rank_quality_s1_i[lane] == level);
      end
      read_count[level] = read_count_q[level] + read_level_count[level];
    end
    for (int lane = 0; lane < OutLinks; lane++) begin
      read_ahead[lane] = '0;
      for (int prior = 0; prior < lane; prior++) begin
        read_ahead[lane] = read_ahead[lane] + TallyWidth'(intake_rank_valid_s1_i[prior] &&
            intake_rank_quality_s1_i[prior] == intake_rank_quality_s1_i[lane]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rank_parity_q <= 1'b0;
      read_live_q <= 1'b0;
      first_rank_q <= '0;
      end_rank_q <= '0;
      read_count_q <= '0;
    end else begin
      read_live_q <= rank_intake_live;
      if (rank_start) begin
        rank_parity_q <= sched_rank.index[0];
        for (int level = 0; level < NumQuality; level++) begin
          first_rank_q[level] <= intake_rank_base_i[level];
          end_rank_q[level]   <= (level == 0) ? intake_rank_total_i : intake_rank_base_i[level-1];
        end
        read_count_q <= '0;
      end else begin
        read_count_q <= read_count;
      end
    end
  end

  // levels above take lower ranks, and no rank reaches the number of output slots
  always_comb begin
    if (rank_start) begin
      assume (32'(intake_rank_total_i) <= NumTracks);
      assume (intake_rank_base_i[0] <= intake_rank_total_i);
      for (int level = 1; level < NumQuality; level++) begin
        for (int above = 0; above < level; above++) begin
          assume (intake_rank_base_i[level] <= intake_rank_base_i[above]);
        end
      end
    end
  end

  // entries come one cycle after a ranking step, at most as many of a level as its bases allow
  always_comb begin
    if (rst_n) begin
      if (!read_live_q) begin
        assume (intake_rank_valid_s1_i == '0);
      end
      for (int level = 0; level < NumQuality; level++) begin
        assume (read_count[level] <= end_rank_q[level] - first_rank_q[level]);
      end
    end
  end

  // one free rank, held constant, stands for every rank that no_shared_rank keeps
  logic [AddrWidth-1:0] watch_rank;
  logic [AddrWidth-1:0] watch_rank_q;
  logic watch_taken_q;
  logic [QualityWidth-1:0] watch_level_q;
  logic [OutLinks-1:0] watch_hit;
  logic [OutLinks-1:0] rank_clash;

  assign watch_rank = watch_rank_i;

  always_ff @(posedge clk_i) begin
    watch_rank_q <= watch_rank_i;
  end

  always_comb begin
    if (!first_q) begin
      assume (watch_rank_i == watch_rank_q);
    end
  end

  always_comb begin
    for (int lane = 0; lane < OutLinks; lane++) begin
      watch_hit[lane]  = rank_valid_s2[lane] && rank_s2[lane] == watch_rank;
      rank_clash[lane] = watch_hit[lane] && watch_taken_q;
      for (int prior = 0; prior < lane; prior++) begin
        if (watch_hit[prior]) begin
          rank_clash[lane] = watch_hit[lane];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      watch_taken_q <= 1'b0;
    end else if (rank_start || flush_i) begin
      watch_taken_q <= 1'b0;
    end else if (watch_hit != '0) begin
      watch_taken_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < OutLinks; lane++) begin
      if (watch_hit[lane]) begin
        watch_level_q <= rank_track_s2[lane].body.quality;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      no_shared_rank : assert (rank_clash == '0);
    end
  end

  for (genvar lane = 0; lane < OutLinks; lane++) begin : g_lane
    always_comb begin
      if (rst_n) begin
        rank_below_count :
        assert (!rank_valid_s2[lane] || 8'(rank_s2[lane]) < summary[rank_parity_s2].event_tracks);
      end
    end
  end

  // lemmas for the induction: the ranks of each level fill its range from the bottom
  logic [NumQuality-1:0][TallyWidth-1:0] stage_count;
  logic [NumQuality-1:0][TallyWidth-1:0] written;
  logic [  OutLinks-1:0][TallyWidth-1:0] stage_rank;

  always_comb begin
    for (int level = 0; level < NumQuality; level++) begin
      stage_count[level] = '0;
      for (int lane = 0; lane < OutLinks; lane++) begin
        stage_count[level] = stage_count[level] + TallyWidth'(
            rank_valid_s2[lane] && rank_track_s2[lane].body.quality == level);
      end
      written[level] = u_rank.next_rank_q[level] - stage_count[level];
    end
    for (int lane = 0; lane < OutLinks; lane++) begin
      stage_rank[lane] = written[rank_track_s2[lane].body.quality];
      for (int prior = 0; prior < lane; prior++) begin
        stage_rank[lane] = stage_rank[lane] + TallyWidth'(rank_valid_s2[prior] &&
            rank_track_s2[prior].body.quality == rank_track_s2[lane].body.quality);
      end
    end
  end

  // the counting-sort stage against the counts above
  for (genvar level = 0; level < NumQuality; level++) begin : g_read
    always_comb begin
      if (rst_n) begin
        next_rank_step_lemma :
        assert (u_rank.next_rank_d[level] == u_rank.next_rank_q[level] + read_level_count[level]);
      end
    end
  end

  for (genvar lane = 0; lane < OutLinks; lane++) begin : g_read_lane
    always_comb begin
      if (rst_n) begin
        lane_rank_lemma :
        assert (u_rank.lane_rank[lane] ==
            u_rank.next_rank_q[intake_rank_quality_s1_i[lane]] + read_ahead[lane]);
      end
    end
  end

  // a ranking in progress started as many cycles ago as its step shows, and
  // the line holds no start older than that
  localparam int unsigned RankCycles = NumTracks / OutLinks;

  logic rank_busy;
  logic [RankStepWidth-1:0] rank_step;
  logic [PeriodCycles:1] line_allowed;

  assign rank_busy = u_rank.u_rank_seq.busy_q;
  assign rank_step = u_rank.u_rank_seq.step_q;

  always_comb begin
    for (int ofs = 1; ofs <= PeriodCycles; ofs++) begin
      if (rank_busy) begin
        line_allowed[ofs] = ofs <= 32'(rank_step);
      end else if (read_live_q) begin
        line_allowed[ofs] = ofs <= RankCycles;
      end else if (rank_valid_s2 != '0) begin
        line_allowed[ofs] = ofs <= RankCycles + 1;
      end else begin
        line_allowed[ofs] = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      line_after_rank_start_lemma : assert ((line_q & ~line_allowed) == '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      read_live_lemma :
      assert (u_rank.read_live_s1 == read_live_q &&
          (!rank_busy || u_rank.u_rank_seq.parity_q == rank_parity_q) &&
          (!read_live_q || u_rank.read_parity_s1 == rank_parity_q));
    end
  end

  always_comb begin
    if (rst_n) begin
      one_start_in_line_lemma : assert ((line_q & (line_q - 1'b1)) == '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      total_lemma :
      assert (32'(end_rank_q[0]) <= NumTracks &&
          summary[rank_parity_q].event_tracks == 8'(end_rank_q[0]));
    end
  end

  always_comb begin
    if (rst_n) begin
      stage_parity_lemma : assert (rank_valid_s2 == '0 || rank_parity_s2 == rank_parity_q);
    end
  end

  // every level lies wholly below the levels above it
  logic [NumQuality-1:0] below_above;

  always_comb begin
    for (int level = 0; level < NumQuality; level++) begin
      below_above[level] = 1'b1;
      for (int above = 0; above < level; above++) begin
        if (end_rank_q[level] > first_rank_q[above]) begin
          below_above[level] = 1'b0;
        end
      end
    end
  end

  for (genvar level = 0; level < NumQuality; level++) begin : g_level
    always_comb begin
      if (rst_n) begin
        level_bounds_lemma :
        assert (first_rank_q[level] <= end_rank_q[level] &&
            (level == 0 || end_rank_q[level] == first_rank_q[level-1]) &&
            below_above[level] &&
            read_count_q[level] <= end_rank_q[level] - first_rank_q[level]);
      end
    end

    always_comb begin
      if (rst_n) begin
        next_rank_lemma :
        assert (u_rank.next_rank_q[level] == first_rank_q[level] + read_count_q[level] &&
            stage_count[level] <= read_count_q[level]);
      end
    end
  end

  for (genvar lane = 0; lane < OutLinks; lane++) begin : g_stage
    always_comb begin
      if (rst_n) begin
        stage_rank_lemma :
        assert (!rank_valid_s2[lane] || TallyWidth'(rank_s2[lane]) == stage_rank[lane]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      watch_lemma :
      assert (!watch_taken_q || (first_rank_q[watch_level_q] <= TallyWidth'(watch_rank) &&
                                 TallyWidth'(watch_rank) < written[watch_level_q]));
    end
  end

endmodule
