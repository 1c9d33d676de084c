module dist_intake_miter
  import bht_pkg::*;
#(
    parameter int unsigned NumLanes = 1,
    parameter int unsigned Cap = 2,
    parameter int unsigned IntakeCycles = 2,
    localparam int unsigned LaneCountWidth = $clog2(NumLanes + 1)
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      flush_i,
    input sched_t                    sched_dist_in_i,
    input cfg_t                      sched_dist_in_cfg_i,
    input geom_stub_t [NumLanes-1:0] geom_dist_stub_i
);

  // what the intake and acceptance hand to the FIFOs and the pop stage
  typedef struct packed {
    logic first;
    logic [SchedIndexWidth-1:0] number;
    logic [NumSectors-1:0][NumLanes-1:0] valid;
    logic [NumSectors-1:0][NumLanes-1:0][LaneCountWidth-1:0] offset;
    dist_entry_t [NumSectors-1:0][NumLanes-1:0] entry;
    logic [NumSectors-1:0][1:0] trunc_flag;
    logic [NumSectors-1:0][TruncCountWidth-1:0] trunc_count;
  } handover_t;

  handover_t gold;
  handover_t gate;

  // reset in the first cycle, the only initial value the proof relies on
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_n = rst_ni && !first_q;

  // unit as it is
  logic gold_open;
  dist_bounds_t gold_bounds_s1;
  logic gold_open_s3;
  logic [NumLanes-1:0][NumSectors-1:0] gold_member_s3;
  dist_payload_t [NumLanes-1:0] gold_payload_s3;

  bht_dist_intake #(
      .IntakeCycles(IntakeCycles)
  ) u_gold_intake (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .flush_i                  (flush_i),
      .sched_dist_in_i          (sched_dist_in_i),
      .sched_dist_in_cfg_i      (sched_dist_in_cfg_i),
      .intake_lane_open_o       (gold_open),
      .intake_lane_bounds_s1_o  (gold_bounds_s1),
      .intake_accept_open_s3_o  (gold_open_s3),
      .intake_accept_first_s3_o (gold.first),
      .intake_accept_number_s3_o(gold.number)
  );

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_gold_lane
    bht_dist_lane u_lane (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_n),
        .flush_i                 (flush_i),
        .intake_lane_open_i      (gold_open),
        .intake_lane_bounds_s1_i (gold_bounds_s1),
        .sched_lane_phi_origin_i (sched_dist_in_cfg_i.phi_origin),
        .geom_lane_stub_i        (geom_dist_stub_i[lane]),
        .lane_accept_member_s3_o (gold_member_s3[lane]),
        .lane_accept_payload_s3_o(gold_payload_s3[lane])
    );
  end

  bht_dist_accept #(
      .NumLanes(NumLanes),
      .Cap     (Cap)
  ) u_gold_accept (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .flush_i                  (flush_i),
      .intake_accept_open_s3_i  (gold_open_s3),
      .intake_accept_first_s3_i (gold.first),
      .intake_accept_number_s3_i(gold.number),
      .lane_accept_member_s3_i  (gold_member_s3),
      .lane_accept_payload_s3_i (gold_payload_s3),
      .accept_fifo_valid_o      (gold.valid),
      .accept_fifo_offset_o     (gold.offset),
      .accept_fifo_entry_o      (gold.entry),
      .accept_pop_trunc_flag_o  (gold.trunc_flag),
      .dist_reg_trunc_o         (gold.trunc_count)
  );

  // changed copy
  logic gate_open;
  dist_bounds_t gate_bounds_s1;
  logic gate_open_s3;
  logic [NumLanes-1:0][NumSectors-1:0] gate_member_s3;
  dist_payload_t [NumLanes-1:0] gate_payload_s3;

  gate_bht_dist_intake #(
      .IntakeCycles(IntakeCycles)
  ) u_gate_intake (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .flush_i                  (flush_i),
      .sched_dist_in_i          (sched_dist_in_i),
      .sched_dist_in_cfg_i      (sched_dist_in_cfg_i),
      .intake_lane_open_o       (gate_open),
      .intake_lane_bounds_s1_o  (gate_bounds_s1),
      .intake_accept_open_s3_o  (gate_open_s3),
      .intake_accept_first_s3_o (gate.first),
      .intake_accept_number_s3_o(gate.number)
  );

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_gate_lane
    gate_bht_dist_lane u_lane (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_n),
        .flush_i                 (flush_i),
        .intake_lane_open_i      (gate_open),
        .intake_lane_bounds_s1_i (gate_bounds_s1),
        .sched_lane_phi_origin_i (sched_dist_in_cfg_i.phi_origin),
        .geom_lane_stub_i        (geom_dist_stub_i[lane]),
        .lane_accept_member_s3_o (gate_member_s3[lane]),
        .lane_accept_payload_s3_o(gate_payload_s3[lane])
    );
  end

  gate_bht_dist_accept #(
      .NumLanes(NumLanes),
      .Cap     (Cap)
  ) u_gate_accept (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .flush_i                  (flush_i),
      .intake_accept_open_s3_i  (gate_open_s3),
      .intake_accept_first_s3_i (gate.first),
      .intake_accept_number_s3_i(gate.number),
      .lane_accept_member_s3_i  (gate_member_s3),
      .lane_accept_payload_s3_i (gate_payload_s3),
      .accept_fifo_valid_o      (gate.valid),
      .accept_fifo_offset_o     (gate.offset),
      .accept_fifo_entry_o      (gate.entry),
      .accept_pop_trunc_flag_o  (gate.trunc_flag),
      .dist_reg_trunc_o         (gate.trunc_count)
  );

  // the FIFOs take an offset and an entry only with its write
  logic same;

  always_comb begin
    same = gold.first == gate.first && gold.number == gate.number && gold.valid == gate.valid &&
        gold.trunc_flag == gate.trunc_flag && gold.trunc_count == gate.trunc_count;
    for (int sector = 0; sector < NumSectors; sector++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (gold.valid[sector][lane] && (gold.offset[sector][lane] != gate.offset[sector][lane] ||
                                         gold.entry[sector][lane] != gate.entry[sector][lane])) begin
          same = 1'b0;
        end
      end
    end
  end

  always_comb begin
    assert (same);
  end

endmodule
