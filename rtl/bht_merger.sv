module bht_merger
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

    input sched_t sched_merge_i,
    input cfg_t   sched_merge_cfg_i,
    input sched_t sched_rank_i,

    input track_lane_t   [  Pipes-1:0]      line_merge_track_i,
    input sector_flags_t [Sectors-1:0][1:0] sector_merge_flags_i,

    input  logic                                                     egress_merge_rd_parity_i,
    input  logic           [$clog2(Sectors*Candidates/OutLinks)-1:0] egress_merge_rd_slot_i,
    output track_lane_t    [                           OutLinks-1:0] merge_egress_track_o,
    output merge_summary_t [                                    1:0] merge_egress_summary_o,
    output vertex_track_t  [                           OutLinks-1:0] merge_vertex_track_o,
    output logic           [                     MergeDropWidth-1:0] merge_reg_owner_drop_o,
    output logic           [                     MergeDropWidth-1:0] merge_reg_dup_drop_o
);

  localparam int unsigned NumTracks = Sectors * Candidates;
  localparam int unsigned AddrWidth = $clog2(NumTracks);
  localparam int unsigned CandWidth = $clog2(Candidates);
  localparam int unsigned RankStepWidth = $clog2(NumTracks / OutLinks);
  localparam int unsigned TallyWidth = $clog2(NumTracks + 1);
  localparam int unsigned NumQuality = 2 ** QualityWidth;

  // intake, track buffer and its read port
  logic intake_dup_clear;
  logic intake_dup_last;
  logic intake_dup_phi;
  logic [CandWidth-1:0] intake_dup_cand;
  logic [Pipes-1:0] intake_dup_take;
  logic [NumQuality-1:0][TallyWidth-1:0] intake_rank_base;
  logic [TallyWidth-1:0] intake_rank_total;
  logic rank_intake_live;
  logic [RankStepWidth-1:0] rank_intake_step;
  logic rank_intake_parity;
  logic [OutLinks-1:0] intake_rank_valid_s1;
  merge_body_t [OutLinks-1:0] intake_rank_body_s1;

  logic dup_merge_done;
  logic [NumTracks-1:0] dup_merge_kept;
  logic [NumTracks-1:0] dup_merge_owner_drop;
  logic [NumTracks-1:0] dup_merge_dup_drop;

  bht_merge_intake #(
      .Pipes     (Pipes),
      .Sectors   (Sectors),
      .Candidates(Candidates),
      .OutLinks  (OutLinks)
  ) u_intake (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .flush_i                (flush_i),
      .sched_merge_i          (sched_merge_i),
      .line_merge_track_i     (line_merge_track_i),
      .intake_dup_clear_o     (intake_dup_clear),
      .intake_dup_last_o      (intake_dup_last),
      .intake_dup_phi_o       (intake_dup_phi),
      .intake_dup_cand_o      (intake_dup_cand),
      .intake_dup_take_o      (intake_dup_take),
      .dup_intake_done_i      (dup_merge_done),
      .dup_intake_kept_i      (dup_merge_kept),
      .dup_intake_owner_drop_i(dup_merge_owner_drop),
      .dup_intake_dup_drop_i  (dup_merge_dup_drop),
      .intake_rank_base_o     (intake_rank_base),
      .intake_rank_total_o    (intake_rank_total),
      .rank_intake_live_i     (rank_intake_live),
      .rank_intake_step_i     (rank_intake_step),
      .rank_intake_parity_i   (rank_intake_parity),
      .intake_rank_valid_s1_o (intake_rank_valid_s1),
      .intake_rank_body_s1_o  (intake_rank_body_s1),
      .merge_vertex_track_o   (merge_vertex_track_o),
      .merge_reg_owner_drop_o (merge_reg_owner_drop_o),
      .merge_reg_dup_drop_o   (merge_reg_dup_drop_o)
  );

  // ownership and duplicates, decided three cycles after the last intake step
  bht_dup_remover #(
      .Pipes     (Pipes),
      .Candidates(Candidates)
  ) u_dup_remover (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .flush_i               (flush_i),
      .sched_dup_cfg_i       (sched_merge_cfg_i),
      .merge_dup_clear_i     (intake_dup_clear),
      .merge_dup_last_i      (intake_dup_last),
      .merge_dup_phi_i       (intake_dup_phi),
      .merge_dup_cand_i      (intake_dup_cand),
      .merge_dup_take_i      (intake_dup_take),
      .line_dup_track_i      (line_merge_track_i),
      .dup_merge_done_o      (dup_merge_done),
      .dup_merge_kept_o      (dup_merge_kept),
      .dup_merge_owner_drop_o(dup_merge_owner_drop),
      .dup_merge_dup_drop_o  (dup_merge_dup_drop)
  );

  // counting-sort ranking and the event summary
  logic [OutLinks-1:0] rank_out_valid_s2;
  logic [OutLinks-1:0][AddrWidth-1:0] rank_out_rank_s2;
  merge_ranked_t [OutLinks-1:0] rank_out_track_s2;
  logic rank_out_parity_s2;
  merge_summary_t [1:0] rank_summary;
  logic [1:0][TrailerEventTracksWidth-1:0] rank_out_event_tracks;

  bht_merge_rank #(
      .Sectors   (Sectors),
      .Candidates(Candidates),
      .OutLinks  (OutLinks)
  ) u_rank (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .flush_i               (flush_i),
      .sched_merge_i         (sched_merge_i),
      .sched_rank_i          (sched_rank_i),
      .sector_merge_flags_i  (sector_merge_flags_i),
      .intake_rank_base_i    (intake_rank_base),
      .intake_rank_total_i   (intake_rank_total),
      .rank_intake_live_o    (rank_intake_live),
      .rank_intake_step_o    (rank_intake_step),
      .rank_intake_parity_o  (rank_intake_parity),
      .intake_rank_valid_s1_i(intake_rank_valid_s1),
      .intake_rank_body_s1_i (intake_rank_body_s1),
      .rank_out_valid_s2_o   (rank_out_valid_s2),
      .rank_out_rank_s2_o    (rank_out_rank_s2),
      .rank_out_track_s2_o   (rank_out_track_s2),
      .rank_out_parity_s2_o  (rank_out_parity_s2),
      .merge_egress_summary_o(rank_summary)
  );

  assign merge_egress_summary_o = rank_summary;

  for (genvar parity = 0; parity < 2; parity++) begin : g_event_tracks
    assign rank_out_event_tracks[parity] = rank_summary[parity].event_tracks;
  end

  // output buffer and the egress read port
  bht_merge_output #(
      .Sectors   (Sectors),
      .Candidates(Candidates),
      .OutLinks  (OutLinks)
  ) u_output (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .rank_out_valid_s2_i     (rank_out_valid_s2),
      .rank_out_rank_s2_i      (rank_out_rank_s2),
      .rank_out_track_s2_i     (rank_out_track_s2),
      .rank_out_parity_s2_i    (rank_out_parity_s2),
      .rank_out_event_tracks_i (rank_out_event_tracks),
      .egress_merge_rd_parity_i(egress_merge_rd_parity_i),
      .egress_merge_rd_slot_i  (egress_merge_rd_slot_i),
      .merge_egress_track_o    (merge_egress_track_o)
  );

endmodule
