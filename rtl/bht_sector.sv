module bht_sector
  import bht_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                                dist_sector_pop_valid_i,
    input logic         [ SchedIndexWidth-1:0] dist_sector_pop_index_i,
    input logic         [WindowCycleWidth-1:0] dist_sector_pop_addr_i,
    input sector_stub_t [                 1:0] dist_sector_pop_stub_i,
    input logic                                dist_sector_truncated_i,

    // the fill start is implied by the pops, and each stage takes its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_t      sched_fill_i,
    input cfg_t        sched_fill_cfg_i,
    input sched_t      sched_scan_i,
    input cfg_t        sched_scan_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input sched_t      sched_assoc_i,
    input cfg_t        sched_assoc_cfg_i,
    input event_desc_t sched_assoc_desc_i,

    input  logic                               line_sector_rd_parity_i,
    input  logic          [CandIndexWidth-1:0] line_sector_rd_cand_i,
    output assoc_cand_t                        sector_line_rd_data_o,
    output sector_flags_t [               1:0] sector_merge_flags_o,
    output logic                               sector_reg_overflow_o
);

  localparam int unsigned Lanes = 2;
  localparam int unsigned StoreAddrWidth = StubStoreAddrWidth;

  // stub store
  logic assoc_store_rd_en;
  logic [StoreAddrWidth-1:0] assoc_store_rd_addr;
  sector_stub_t [Lanes-1:0] store_assoc_rd_data;

  bht_stub_store #(
      .Lanes    (Lanes),
      .Slots    (StoreSlots),
      .SlotDepth(Period)
  ) u_store (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .dist_store_pop_valid_i(dist_sector_pop_valid_i),
      .dist_store_pop_index_i(dist_sector_pop_index_i),
      .dist_store_pop_addr_i (dist_sector_pop_addr_i),
      .dist_store_pop_stub_i (dist_sector_pop_stub_i),
      .assoc_store_rd_en_i   (assoc_store_rd_en),
      .assoc_store_rd_addr_i (assoc_store_rd_addr),
      .store_assoc_rd_data_o (store_assoc_rd_data)
  );

  // accumulator
  logic acc_peak_row_valid;
  logic acc_peak_row_parity;
  logic [RowWidth-1:0] acc_peak_row_index;
  bin_t [NumCols-1:0] acc_peak_row_bins;

  bht_accumulator #(
      .Cols (NumCols),
      .Rows (NumRows),
      .Lanes(Lanes)
  ) u_accumulator (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .flush_i              (flush_i),
      .dist_acc_pop_valid_i (dist_sector_pop_valid_i),
      .dist_acc_pop_parity_i(dist_sector_pop_index_i[0]),
      .dist_acc_pop_stub_i  (dist_sector_pop_stub_i),
      .sched_acc_k_field_i  (sched_fill_cfg_i.k_field),
      .sched_scan_i         (sched_scan_i),
      .acc_peak_row_valid_o (acc_peak_row_valid),
      .acc_peak_row_parity_o(acc_peak_row_parity),
      .acc_peak_row_index_o (acc_peak_row_index),
      .acc_peak_row_bins_o  (acc_peak_row_bins)
  );

  // peak finder
  candidate_t [1:0][NumCands-1:0] peak_assoc_list;
  sector_flags_t [1:0] peak_assoc_flags;

  bht_peak_finder #(
      .Cols        (NumCols),
      .Rows        (NumRows),
      .Cands       (NumCands),
      .WindowCycles(Period)
  ) u_peak_finder (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .flush_i               (flush_i),
      .dist_peak_pop_valid_i (dist_sector_pop_valid_i),
      .dist_peak_pop_parity_i(dist_sector_pop_index_i[0]),
      .dist_peak_pop_addr_i  (dist_sector_pop_addr_i),
      .dist_peak_truncated_i (dist_sector_truncated_i),
      .sched_peak_start_i    (sched_scan_i.start),
      .sched_peak_parity_i   (sched_scan_i.index[0]),
      .sched_peak_threshold_i(sched_scan_cfg_i.peak_threshold),
      .acc_peak_row_valid_i  (acc_peak_row_valid),
      .acc_peak_row_parity_i (acc_peak_row_parity),
      .acc_peak_row_index_i  (acc_peak_row_index),
      .acc_peak_row_bins_i   (acc_peak_row_bins),
      .peak_assoc_list_o     (peak_assoc_list),
      .peak_assoc_flags_o    (peak_assoc_flags),
      .peak_reg_overflow_o   (sector_reg_overflow_o)
  );

  // associator
  bht_associator u_associator (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .flush_i                (flush_i),
      .sched_assoc_i          (sched_assoc_i),
      .sched_assoc_cfg_i      (sched_assoc_cfg_i),
      .sched_assoc_desc_i     (sched_assoc_desc_i),
      .peak_assoc_list_i      (peak_assoc_list),
      .peak_assoc_flags_i     (peak_assoc_flags),
      .assoc_store_rd_en_o    (assoc_store_rd_en),
      .assoc_store_rd_addr_o  (assoc_store_rd_addr),
      .store_assoc_rd_data_i  (store_assoc_rd_data),
      .line_sector_rd_parity_i(line_sector_rd_parity_i),
      .line_sector_rd_cand_i  (line_sector_rd_cand_i),
      .sector_line_rd_data_o  (sector_line_rd_data_o),
      .sector_merge_flags_o   (sector_merge_flags_o)
  );

endmodule
