module bht_merge_rank
  import bht_pkg::*;
#(
    parameter int unsigned Sectors = bht_pkg::NumSectors,
    parameter int unsigned Candidates = bht_pkg::NumCands,
    parameter int unsigned OutLinks = bht_pkg::NumOutLinks,
    localparam int unsigned NumTracks = Sectors * Candidates,
    localparam int unsigned AddrWidth = $clog2(NumTracks),
    localparam int unsigned TallyWidth = $clog2(NumTracks + 1),
    localparam int unsigned RankStepWidth = $clog2(NumTracks / OutLinks),
    localparam int unsigned NumQuality = 2 ** QualityWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input sched_t                           sched_merge_i,
    input sched_t                           sched_rank_i,
    input sector_flags_t [Sectors-1:0][1:0] sector_merge_flags_i,

    input logic [NumQuality-1:0][TallyWidth-1:0] intake_rank_base_i,
    input logic [TallyWidth-1:0]                 intake_rank_total_i,

    output logic                            rank_intake_live_o,
    output logic        [RankStepWidth-1:0] rank_intake_step_o,
    output logic                            rank_intake_parity_o,
    input  logic        [     OutLinks-1:0] intake_rank_valid_s1_i,
    input  merge_body_t [     OutLinks-1:0] intake_rank_body_s1_i,

    output logic           [OutLinks-1:0]                rank_out_valid_s2_o,
    output logic           [OutLinks-1:0][AddrWidth-1:0] rank_out_rank_s2_o,
    output merge_ranked_t  [OutLinks-1:0]                rank_out_track_s2_o,
    output logic                                         rank_out_parity_s2_o,
    output merge_summary_t [         1:0]                merge_egress_summary_o
);

  localparam int unsigned ReadLanes = OutLinks;
  localparam int unsigned RankCycles = NumTracks / ReadLanes;
  localparam int unsigned LinkWidth = $clog2(OutLinks);

  // flags of the event in intake, held for its summary
  logic intake_clear;
  sector_flags_t [Sectors-1:0] intake_flags_q;

  assign intake_clear = sched_merge_i.start & ~flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_flags_q <= '0;
    end else if (intake_clear) begin
      for (int sector = 0; sector < Sectors; sector++) begin
        intake_flags_q[sector] <= sector_merge_flags_i[sector][sched_merge_i.index[0]];
      end
    end
  end

  // ranking sequencing, busy is read only by the bound checker
  logic rank_start;
  // verilator lint_off UNUSEDSIGNAL
  logic rank_busy_q;
  // verilator lint_on UNUSEDSIGNAL
  logic rank_live;
  logic [RankStepWidth-1:0] rank_step;
  logic rank_parity;

  assign rank_start = sched_rank_i.start & ~flush_i;

  // the held parity is not needed, because ranking ends with its last step
  // verilator lint_off PINCONNECTEMPTY
  bht_event_seq #(
      .Steps(RankCycles)
  ) u_rank_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .start_i          (rank_start),
      .start_parity_i   (sched_rank_i.index[0]),
      .seq_busy_o       (rank_busy_q),
      .seq_live_o       (rank_live),
      .seq_step_o       (rank_step),
      .seq_parity_o     (rank_parity),
      .seq_held_parity_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign rank_intake_live_o   = rank_live;
  assign rank_intake_step_o   = rank_step;
  assign rank_intake_parity_o = rank_parity;

  // summary for egress
  merge_summary_t [1:0] summary_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q <= '0;
    end else if (rank_start) begin
      summary_q[rank_parity].event_tracks <= TrailerEventTracksWidth'(intake_rank_total_i);
      for (int link = 0; link < OutLinks; link++) begin
        summary_q[rank_parity].link_tracks[link] <= TrailerLinkTracksWidth'(
            (intake_rank_total_i + TallyWidth'(OutLinks - 1 - link)) >> LinkWidth);
      end
      for (int sector = 0; sector < Sectors; sector++) begin
        summary_q[rank_parity].truncated[sector] <= intake_flags_q[sector].truncated;
        summary_q[rank_parity].overflow[sector]  <= intake_flags_q[sector].overflow;
      end
    end
  end

  assign merge_egress_summary_o = summary_q;

  // the buffer read returns one cycle after the step
  // after a flush the two stages below may still write the output buffer, which is
  // harmless because the next event rewrites it up to its own track count
  logic read_live_s1;
  logic read_parity_s1;
  logic [RankStepWidth-1:0] read_step_s1;
  logic [ReadLanes-1:0] read_valid_s1;
  merge_body_t [ReadLanes-1:0] read_body_s1;

  assign read_valid_s1 = intake_rank_valid_s1_i;
  assign read_body_s1  = intake_rank_body_s1_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_live_s1 <= 1'b0;
    end else begin
      read_live_s1 <= rank_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_live) begin
      read_parity_s1 <= rank_parity;
      read_step_s1   <= rank_step;
    end
  end

  // rank by counting sort
  logic [NumQuality-1:0][TallyWidth-1:0] next_rank_q;
  logic [NumQuality-1:0][TallyWidth-1:0] next_rank_d;
  logic [ ReadLanes-1:0][TallyWidth-1:0] lane_rank;

  always_comb begin
    next_rank_d = next_rank_q;
    for (int lane = 0; lane < ReadLanes; lane++) begin
      lane_rank[lane] = next_rank_q[read_body_s1[lane].quality];
      for (int prior = 0; prior < lane; prior++) begin
        if (read_valid_s1[prior] && read_body_s1[prior].quality == read_body_s1[lane].quality) begin
          lane_rank[lane] = lane_rank[lane] + 1'b1;
        end
      end
      if (read_valid_s1[lane]) begin
        next_rank_d[read_body_s1[lane].quality] = next_rank_d[read_body_s1[lane].quality] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_rank_q <= '0;
    end else if (rank_start) begin
      next_rank_q <= intake_rank_base_i;
    end else if (read_live_s1) begin
      next_rank_q <= next_rank_d;
    end
  end

  logic [ReadLanes-1:0] rank_valid_s2;
  logic [ReadLanes-1:0][AddrWidth-1:0] rank_s2;
  merge_ranked_t [ReadLanes-1:0] rank_track_s2;
  logic rank_parity_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_valid_s2 <= '0;
    end else begin
      rank_valid_s2 <= read_valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_live_s1) begin
      rank_parity_s2 <= read_parity_s1;
      for (int lane = 0; lane < ReadLanes; lane++) begin
        rank_s2[lane] <= AddrWidth'(lane_rank[lane]);
        rank_track_s2[lane].body <= read_body_s1[lane];
        {rank_track_s2[lane].sector, rank_track_s2[lane].cand} <= {read_step_s1, LinkWidth'(lane)};
      end
    end
  end

  assign rank_out_valid_s2_o  = rank_valid_s2;
  assign rank_out_rank_s2_o   = rank_s2;
  assign rank_out_track_s2_o  = rank_track_s2;
  assign rank_out_parity_s2_o = rank_parity_s2;

endmodule
