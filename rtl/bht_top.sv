module bht_top
  import bht_pkg::*;
#(
    parameter bit EstimatorEnable = 1'b1,
    parameter bit VertexEnable = 1'b1
) (
    input logic clk,
    input logic rst_ni,

    input logic [NumLinks-1:0]                rx_valid_i,
    input logic [NumLinks-1:0]                rx_ctrl_i,
    input logic [NumLinks-1:0][WordWidth-1:0] rx_data_i,

    output logic [NumOutLinks-1:0]                tx_valid_o,
    output logic [NumOutLinks-1:0]                tx_ctrl_o,
    output logic [NumOutLinks-1:0][WordWidth-1:0] tx_data_o,

    input  logic        PSEL,
    input  logic        PENABLE,
    input  logic        PWRITE,
    input  logic [15:0] PADDR,
    input  logic [31:0] PWDATA,
    input  logic [ 3:0] PSTRB,
    input  logic [ 2:0] PPROT,
    output logic        PREADY,
    output logic [31:0] PRDATA,
    output logic        PSLVERR
);

  logic rst_n;
  logic reset_reg_upset;

  // size parameters the schedule depends on
  if (SkewBudget < 2) begin : g_skew_check
    $error("bht_top: the skew budget must be at least 2 cycles");
  end
  if (StubCycles < (SectorCap + NumPairs - 1) / NumPairs) begin : g_fill_check
    $error("bht_top: a full sector must be able to arrive within the stub cycles");
  end
  if (SectorFifoDepth < SectorFifoBound) begin : g_fifo_check
    $error("bht_top: the sector FIFO is shallower than its worst fill");
  end
  if (NumRows > Period || 2 * NumCands + 4 > Period) begin : g_scan_check
    $error("bht_top: the scan or the candidate read does not fit in a period");
  end
  if (LatVote + NumRows + LatPeak >= (StoreSlots - 2) * Period) begin : g_store_check
    $error("bht_top: association would read a store slot that the fill has reused");
  end
  // the estimator works from the parity copy of its event, which the event two periods later
  // reloads, so its candidate reads and pipeline must end before that
  if (EstimatorEnable && (2 * NumCands + LatEstimator - 2 >= 2 * Period ||
      LatEstimator + 2 >= 2 * Period)) begin : g_estimator_check
    $error("bht_top: the estimator outlasts the parity copy of its event");
  end
  if (OutFrameWords > Period) begin : g_frame_check
    $error("bht_top: the output frame does not fit in a period");
  end
  // the next rank start clears the vertex bank four cycles after the last fill
  if (VertexEnable && OutSlots + 4 > Period) begin : g_vertex_check
    $error("bht_top: the vertex search does not end before the next fill");
  end

  // ingress
  lane_slot_t [NumPairs-1:0] align_geom_lane;
  logic align_sched_period_start;
  logic align_sched_flush;
  logic align_sched_desc_valid;
  event_desc_t align_sched_desc;
  logic align_reg_locked;
  align_count_t align_reg_count;
  logic align_reg_upset;

  // geometry
  geom_stub_t [NumPairs-1:0] geom_dist_stub;
  logic [NumPairs-1:0] geom_reg_bend_drop;
  logic [NumPairs-1:0] geom_reg_lut_ack;
  logic [NumPairs-1:0][WordWidth-1:0] geom_reg_lut_rdata;
  logic [NumPairs-1:0] geom_reg_lut_error;
  geom_ecc_t [NumPairs-1:0] geom_reg_ecc;
  logic [NumPairs-1:0] geom_reg_upset;
  logic geom_sched_table_drop;

  // distributor
  logic dist_sector_pop_valid;
  logic [SchedIndexWidth-1:0] dist_sector_pop_index;
  logic [WindowCycleWidth-1:0] dist_sector_pop_addr;
  sector_stub_t [NumSectors-1:0][1:0] dist_sector_pop_stub;
  logic [NumSectors-1:0] dist_sector_truncated;
  logic [NumSectors-1:0][TruncCountWidth-1:0] dist_reg_trunc;
  logic dist_reg_upset;

  // sectors
  logic [NumSectors-1:0] line_sector_rd_parity;
  logic [NumSectors-1:0][CandIndexWidth-1:0] line_sector_rd_cand;
  assoc_cand_t [NumSectors-1:0] sector_line_rd_data;
  sector_flags_t [NumSectors-1:0][1:0] sector_merge_flags;
  logic [NumSectors-1:0] sector_reg_overflow;

  // track builders
  track_lane_t [NumPipes-1:0] line_merge_track;
  logic [NumPipes-1:0] line_reg_reject;

  // merger and egress
  logic egress_merge_rd_parity;
  logic [OutSlotIndexWidth-1:0] egress_merge_rd_slot;
  track_lane_t [NumOutLinks-1:0] merge_egress_track;
  merge_summary_t [1:0] merge_egress_summary;
  // read only by the vertex histogrammer, which some builds leave out
  // verilator lint_off UNUSEDSIGNAL
  vertex_track_t [NumOutLinks-1:0] merge_vertex_track;
  // verilator lint_on UNUSEDSIGNAL
  logic [MergeDropWidth-1:0] merge_reg_owner_drop;
  logic [MergeDropWidth-1:0] merge_reg_dup_drop;

  // vertex histogrammer
  vertex_result_t [1:0] vertex_egress_result;

  // register file
  cfg_t reg_cfg;
  logic reg_align_relock;
  lut_req_t reg_geom_lut;
  logic reg_geom_scrub;

  // schedule
  sched_t sched_geom;
  cfg_t sched_geom_cfg;
  sched_t sched_dist_in;
  cfg_t sched_dist_in_cfg;
  sched_t sched_fill;
  cfg_t sched_fill_cfg;
  sched_t sched_scan;
  cfg_t sched_scan_cfg;
  sched_t sched_assoc;
  cfg_t sched_assoc_cfg;
  event_desc_t sched_assoc_desc;
  sched_t sched_track;
  cfg_t sched_track_cfg;
  sched_t sched_merge;
  cfg_t sched_merge_cfg;
  sched_t sched_rank;
  // verilator lint_off UNUSEDSIGNAL
  cfg_t sched_rank_cfg;
  // verilator lint_on UNUSEDSIGNAL
  sched_t sched_egress;
  event_desc_t sched_egress_desc;
  logic sched_egress_table_error;
  logic sched_reg_upset;

  bht_reset_sync u_reset_sync (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .rst_no(rst_n),
      .reset_reg_upset_o(reset_reg_upset)
  );

  bht_ingress u_ingress (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .rx_valid_i                (rx_valid_i),
      .rx_ctrl_i                 (rx_ctrl_i),
      .rx_data_i                 (rx_data_i),
      .reg_align_cfg_i           (reg_cfg),
      .reg_align_relock_i        (reg_align_relock),
      .align_geom_lane_o         (align_geom_lane),
      .align_sched_period_start_o(align_sched_period_start),
      .align_sched_flush_o       (align_sched_flush),
      .align_sched_desc_valid_o  (align_sched_desc_valid),
      .align_sched_desc_o        (align_sched_desc),
      .align_reg_locked_o        (align_reg_locked),
      .align_reg_count_o         (align_reg_count),
      .align_reg_upset_o         (align_reg_upset)
  );

  bht_schedule #(
      .EstimatorEnable(EstimatorEnable)
  ) u_schedule (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .align_sched_period_start_i(align_sched_period_start),
      .align_sched_flush_i       (align_sched_flush),
      .align_sched_desc_valid_i  (align_sched_desc_valid),
      .align_sched_desc_i        (align_sched_desc),
      .reg_sched_cfg_i           (reg_cfg),
      .geom_sched_table_drop_i   (geom_sched_table_drop),
      .sched_geom_o              (sched_geom),
      .sched_geom_cfg_o          (sched_geom_cfg),
      .sched_dist_in_o           (sched_dist_in),
      .sched_dist_in_cfg_o       (sched_dist_in_cfg),
      .sched_fill_o              (sched_fill),
      .sched_fill_cfg_o          (sched_fill_cfg),
      .sched_scan_o              (sched_scan),
      .sched_scan_cfg_o          (sched_scan_cfg),
      .sched_assoc_o             (sched_assoc),
      .sched_assoc_cfg_o         (sched_assoc_cfg),
      .sched_assoc_desc_o        (sched_assoc_desc),
      .sched_track_o             (sched_track),
      .sched_track_cfg_o         (sched_track_cfg),
      .sched_merge_o             (sched_merge),
      .sched_merge_cfg_o         (sched_merge_cfg),
      .sched_rank_o              (sched_rank),
      .sched_rank_cfg_o          (sched_rank_cfg),
      .sched_egress_o            (sched_egress),
      .sched_egress_desc_o       (sched_egress_desc),
      .sched_egress_table_error_o(sched_egress_table_error),
      .sched_reg_upset_o         (sched_reg_upset)
  );

  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_geom
    bht_geom #(
        .PairIndex(pair)
    ) u_geom (
        .clk_i               (clk),
        .rst_ni              (rst_n),
        .flush_i             (align_sched_flush),
        .sched_geom_i        (sched_geom),
        .sched_geom_cfg_i    (sched_geom_cfg),
        .align_geom_lane_i   (align_geom_lane[pair]),
        .geom_dist_stub_o    (geom_dist_stub[pair]),
        .geom_reg_bend_drop_o(geom_reg_bend_drop[pair]),
        .reg_geom_scrub_i    (reg_geom_scrub),
        .reg_geom_lut_i      (reg_geom_lut),
        .geom_reg_lut_ack_o  (geom_reg_lut_ack[pair]),
        .geom_reg_lut_error_o(geom_reg_lut_error[pair]),
        .geom_reg_lut_rdata_o(geom_reg_lut_rdata[pair]),
        .geom_reg_ecc_o      (geom_reg_ecc[pair]),
        .geom_reg_upset_o    (geom_reg_upset[pair])
    );
  end

  // stubs dropped for an uncorrectable entry flag their event
  always_comb begin
    geom_sched_table_drop = 1'b0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      geom_sched_table_drop |= geom_reg_ecc[pair].drop;
    end
  end

  bht_distributor u_distributor (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .flush_i                (align_sched_flush),
      .sched_dist_in_i        (sched_dist_in),
      .sched_dist_in_cfg_i    (sched_dist_in_cfg),
      .sched_fill_i           (sched_fill),
      .geom_dist_stub_i       (geom_dist_stub),
      .dist_sector_pop_valid_o(dist_sector_pop_valid),
      .dist_sector_pop_index_o(dist_sector_pop_index),
      .dist_sector_pop_addr_o (dist_sector_pop_addr),
      .dist_sector_pop_stub_o (dist_sector_pop_stub),
      .dist_sector_truncated_o(dist_sector_truncated),
      .dist_reg_trunc_o       (dist_reg_trunc),
      .dist_reg_upset_o       (dist_reg_upset)
  );

  for (genvar sector = 0; sector < NumSectors; sector++) begin : g_sector
    bht_sector u_sector (
        .clk_i                  (clk),
        .rst_ni                 (rst_n),
        .flush_i                (align_sched_flush),
        .dist_sector_pop_valid_i(dist_sector_pop_valid),
        .dist_sector_pop_index_i(dist_sector_pop_index),
        .dist_sector_pop_addr_i (dist_sector_pop_addr),
        .dist_sector_pop_stub_i (dist_sector_pop_stub[sector]),
        .dist_sector_truncated_i(dist_sector_truncated[sector]),
        .sched_fill_i           (sched_fill),
        .sched_fill_cfg_i       (sched_fill_cfg),
        .sched_scan_i           (sched_scan),
        .sched_scan_cfg_i       (sched_scan_cfg),
        .sched_assoc_i          (sched_assoc),
        .sched_assoc_cfg_i      (sched_assoc_cfg),
        .sched_assoc_desc_i     (sched_assoc_desc),
        .line_sector_rd_parity_i(line_sector_rd_parity[sector]),
        .line_sector_rd_cand_i  (line_sector_rd_cand[sector]),
        .sector_line_rd_data_o  (sector_line_rd_data[sector]),
        .sector_merge_flags_o   (sector_merge_flags[sector]),
        .sector_reg_overflow_o  (sector_reg_overflow[sector])
    );
  end

  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_track
    if (EstimatorEnable) begin : g_estimator
      bht_estimator #(
          .PipeIndex(pipe)
      ) u_estimator (
          .clk_i                  (clk),
          .rst_ni                 (rst_n),
          .flush_i                (align_sched_flush),
          .sched_track_i          (sched_track),
          .sched_track_cfg_i      (sched_track_cfg),
          .line_sector_rd_parity_o(line_sector_rd_parity[2*pipe+:2]),
          .line_sector_rd_cand_o  (line_sector_rd_cand[2*pipe+:2]),
          .sector_line_rd_data_i  (sector_line_rd_data[2*pipe+:2]),
          .line_merge_track_o     (line_merge_track[pipe]),
          .line_reg_reject_o      (line_reg_reject[pipe])
      );
    end else begin : g_line
      bht_track_line #(
          .PipeIndex(pipe)
      ) u_line (
          .clk_i                  (clk),
          .rst_ni                 (rst_n),
          .flush_i                (align_sched_flush),
          .sched_track_i          (sched_track),
          .sched_track_cfg_i      (sched_track_cfg),
          .line_sector_rd_parity_o(line_sector_rd_parity[2*pipe+:2]),
          .line_sector_rd_cand_o  (line_sector_rd_cand[2*pipe+:2]),
          .sector_line_rd_data_i  (sector_line_rd_data[2*pipe+:2]),
          .line_merge_track_o     (line_merge_track[pipe]),
          .line_reg_reject_o      (line_reg_reject[pipe])
      );
    end
  end

  bht_merger u_merger (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .flush_i                 (align_sched_flush),
      .sched_merge_i           (sched_merge),
      .sched_merge_cfg_i       (sched_merge_cfg),
      .sched_rank_i            (sched_rank),
      .line_merge_track_i      (line_merge_track),
      .sector_merge_flags_i    (sector_merge_flags),
      .egress_merge_rd_parity_i(egress_merge_rd_parity),
      .egress_merge_rd_slot_i  (egress_merge_rd_slot),
      .merge_egress_track_o    (merge_egress_track),
      .merge_egress_summary_o  (merge_egress_summary),
      .merge_vertex_track_o    (merge_vertex_track),
      .merge_reg_owner_drop_o  (merge_reg_owner_drop),
      .merge_reg_dup_drop_o    (merge_reg_dup_drop)
  );

  if (VertexEnable) begin : g_vertex
    bht_vertex u_vertex (
        .clk_i                 (clk),
        .rst_ni                (rst_n),
        .flush_i               (align_sched_flush),
        .sched_rank_i          (sched_rank),
        .sched_rank_cfg_i      (sched_rank_cfg),
        .merge_vertex_track_i  (merge_vertex_track),
        .vertex_egress_result_o(vertex_egress_result)
    );
  end else begin : g_no_vertex
    assign vertex_egress_result = '0;
  end

  bht_egress #(
      .VertexEnable(VertexEnable)
  ) u_egress (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .flush_i                   (align_sched_flush),
      .sched_egress_i            (sched_egress),
      .sched_egress_desc_i       (sched_egress_desc),
      .sched_egress_table_error_i(sched_egress_table_error),
      .egress_merge_rd_parity_o  (egress_merge_rd_parity),
      .egress_merge_rd_slot_o    (egress_merge_rd_slot),
      .merge_egress_track_i      (merge_egress_track),
      .merge_egress_summary_i    (merge_egress_summary),
      .vertex_egress_result_i    (vertex_egress_result),
      .tx_valid_o                (tx_valid_o),
      .tx_ctrl_o                 (tx_ctrl_o),
      .tx_data_o                 (tx_data_o)
  );

  bht_regfile #(
      .EstimatorEnable(EstimatorEnable),
      .VertexEnable   (VertexEnable)
  ) u_regfile (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .psel_i                  (PSEL),
      .penable_i               (PENABLE),
      .pwrite_i                (PWRITE),
      .paddr_i                 (PADDR),
      .pwdata_i                (PWDATA),
      .pstrb_i                 (PSTRB),
      .pprot_i                 (PPROT),
      .pready_o                (PREADY),
      .prdata_o                (PRDATA),
      .pslverr_o               (PSLVERR),
      .align_reg_period_start_i(align_sched_period_start),
      .align_reg_locked_i      (align_reg_locked),
      .align_reg_desc_valid_i  (align_sched_desc_valid),
      .align_reg_desc_i        (align_sched_desc),
      .align_reg_count_i       (align_reg_count),
      .geom_reg_bend_drop_i    (geom_reg_bend_drop),
      .dist_reg_trunc_i        (dist_reg_trunc),
      .sector_reg_overflow_i   (sector_reg_overflow),
      .line_reg_reject_i       (line_reg_reject),
      .merge_reg_owner_drop_i  (merge_reg_owner_drop),
      .merge_reg_dup_drop_i    (merge_reg_dup_drop),
      .reg_cfg_o               (reg_cfg),
      .reg_align_relock_o      (reg_align_relock),
      .reg_geom_lut_o          (reg_geom_lut),
      .geom_reg_lut_ack_i      (geom_reg_lut_ack),
      .geom_reg_lut_rdata_i    (geom_reg_lut_rdata),
      .geom_reg_lut_error_i    (geom_reg_lut_error),
      .geom_reg_ecc_i          (geom_reg_ecc),
      .reg_geom_scrub_o        (reg_geom_scrub),
      .reset_reg_upset_i       (reset_reg_upset),
      .align_reg_upset_i       (align_reg_upset),
      .sched_reg_upset_i       (sched_reg_upset),
      .geom_reg_upset_i        (geom_reg_upset),
      .dist_reg_upset_i        (dist_reg_upset)
  );

endmodule
