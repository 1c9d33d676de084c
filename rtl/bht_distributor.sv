module bht_distributor
  import bht_pkg::*;
#(
    parameter int unsigned NumLanes = NumPairs,
    parameter int unsigned Cap = SectorCap,
    parameter int unsigned FifoDepth = SectorFifoDepth,
    parameter int unsigned IntakeCycles = StubCycles,
    parameter int unsigned WindowCycles = Period,
    parameter int unsigned FillDelay = OfsFill - OfsDistIn
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     flush_i,
    input  sched_t                                                   sched_dist_in_i,
    // only the sector boundaries, margins and phi origins are used
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                                                     sched_dist_in_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // The window runs FillDelay cycles behind the intake start, so that the
    // registered pop ports show window cycle 0 in the cycle of this pulse.
    // Only bht_distributor_chk compares the two.
    // verilator lint_off UNUSEDSIGNAL
    input  sched_t                                                   sched_fill_i,
    // verilator lint_on UNUSEDSIGNAL
    input  geom_stub_t   [        NumLanes-1:0]                      geom_dist_stub_i,
    output logic                                                     dist_sector_pop_valid_o,
    output logic         [ SchedIndexWidth-1:0]                      dist_sector_pop_index_o,
    output logic         [WindowCycleWidth-1:0]                      dist_sector_pop_addr_o,
    output sector_stub_t [      NumSectors-1:0][                1:0] dist_sector_pop_stub_o,
    output logic         [      NumSectors-1:0]                      dist_sector_truncated_o,
    output logic         [      NumSectors-1:0][TruncCountWidth-1:0] dist_reg_trunc_o,
    output logic                                                     dist_reg_upset_o
);

  localparam int unsigned NumReads = 2;
  localparam int unsigned LaneCountWidth = $clog2(NumLanes + 1);
  localparam int unsigned WindowWidth = $clog2(WindowCycles);
  localparam int unsigned FillWidth = $clog2(FifoDepth + 1);
  localparam int unsigned PopWidth = $clog2(NumReads + 1);
  localparam int unsigned EntryWidth = $bits(dist_entry_t);

  // event bounds and stage markers, the intake flag is read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic intake_open;
  // verilator lint_on UNUSEDSIGNAL
  dist_bounds_t bounds_s1;
  logic open_s3;
  logic first_s3;
  logic parity_s3;

  bht_dist_intake #(
      .IntakeCycles(IntakeCycles)
  ) u_intake (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .flush_i                  (flush_i),
      .sched_dist_in_i          (sched_dist_in_i),
      .sched_dist_in_cfg_i      (sched_dist_in_cfg_i),
      .intake_lane_open_o       (intake_open),
      .intake_lane_bounds_s1_o  (bounds_s1),
      .intake_accept_open_s3_o  (open_s3),
      .intake_accept_first_s3_o (first_s3),
      .intake_accept_parity_s3_o(parity_s3)
  );

  // sector membership, overlap copies and local phi, one lane each
  logic [NumLanes-1:0][NumSectors-1:0] member_s3;
  dist_payload_t [NumLanes-1:0] payload_s3;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    bht_dist_lane u_lane (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_ni),
        .flush_i                 (flush_i),
        .intake_lane_open_i      (intake_open),
        .intake_lane_bounds_s1_i (bounds_s1),
        .sched_lane_phi_origin_i (sched_dist_in_cfg_i.phi_origin),
        .geom_lane_stub_i        (geom_dist_stub_i[lane]),
        .lane_accept_member_s3_o (member_s3[lane]),
        .lane_accept_payload_s3_o(payload_s3[lane])
    );
  end

  // cap, truncation and write offsets
  logic [NumSectors-1:0][NumLanes-1:0] sector_accepted;
  logic [NumSectors-1:0][NumLanes-1:0][LaneCountWidth-1:0] sector_offset;
  dist_entry_t [NumSectors-1:0][NumLanes-1:0] sector_entry;
  logic [NumSectors-1:0][1:0] trunc_flag;

  bht_dist_accept #(
      .NumLanes(NumLanes),
      .Cap     (Cap)
  ) u_accept (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .flush_i                  (flush_i),
      .intake_accept_open_s3_i  (open_s3),
      .intake_accept_first_s3_i (first_s3),
      .intake_accept_parity_s3_i(parity_s3),
      .lane_accept_member_s3_i  (member_s3),
      .lane_accept_payload_s3_i (payload_s3),
      .accept_fifo_valid_o      (sector_accepted),
      .accept_fifo_offset_o     (sector_offset),
      .accept_fifo_entry_o      (sector_entry),
      .accept_pop_trunc_flag_o  (trunc_flag),
      .dist_reg_trunc_o         (dist_reg_trunc_o)
  );

  // intake FIFOs, the fill and head parities are read only by the bound checker
  logic [NumSectors-1:0][PopWidth-1:0] sector_pop_count;
  dist_entry_t [NumSectors-1:0][NumReads-1:0] sector_head;
  logic [NumSectors-1:0][NumReads-1:0] sector_head_valid;
  logic [NumSectors-1:0] sector_upset;
  // verilator lint_off UNUSEDSIGNAL
  logic [NumSectors-1:0][FillWidth-1:0] sector_fill;
  logic [NumSectors-1:0][NumReads-1:0] head_parity;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar sector = 0; sector < NumSectors; sector++) begin : g_sector
    logic [NumLanes-1:0][EntryWidth-1:0] write_data;
    logic [NumReads-1:0][EntryWidth-1:0] head_data;

    assign write_data = sector_entry[sector];

    bht_sector_fifo #(
        .Depth   (FifoDepth),
        .NumWrite(NumLanes),
        .NumRead (NumReads),
        .Width   (EntryWidth)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_i),
        .wr_valid_i  (sector_accepted[sector]),
        .wr_data_i   (write_data),
        .wr_offset_i (sector_offset[sector]),
        .pop_count_i (sector_pop_count[sector]),
        .head_data_o (head_data),
        .head_valid_o(sector_head_valid[sector]),
        .fill_o      (sector_fill[sector]),
        .upset_o     (sector_upset[sector])
    );

    for (genvar read = 0; read < NumReads; read++) begin : g_head
      assign sector_head[sector][read] = dist_entry_t'(head_data[read]);
      assign head_parity[sector][read] = sector_head[sector][read].parity;
    end
  end

  // fill window and registered pop ports, the window is read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic window_open;
  logic [WindowWidth-1:0] window_cycle;
  logic window_parity;
  // verilator lint_on UNUSEDSIGNAL

  bht_dist_pop #(
      .WindowCycles(WindowCycles),
      .FillDelay   (FillDelay)
  ) u_pop (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .flush_i                (flush_i),
      .sched_dist_in_i        (sched_dist_in_i),
      .fifo_pop_head_i        (sector_head),
      .fifo_pop_head_valid_i  (sector_head_valid),
      .accept_pop_trunc_flag_i(trunc_flag),
      .pop_fifo_count_o       (sector_pop_count),
      .pop_window_open_o      (window_open),
      .pop_window_cycle_o     (window_cycle),
      .pop_window_parity_o    (window_parity),
      .dist_sector_pop_valid_o(dist_sector_pop_valid_o),
      .dist_sector_pop_index_o(dist_sector_pop_index_o),
      .dist_sector_pop_addr_o (dist_sector_pop_addr_o),
      .dist_sector_pop_stub_o (dist_sector_pop_stub_o),
      .dist_sector_truncated_o(dist_sector_truncated_o)
  );

  // copies that disagree, one flop as in every unit
  logic upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= 1'b0;
    end else begin
      upset_q <= |sector_upset;
    end
  end

  assign dist_reg_upset_o = upset_q;

endmodule
