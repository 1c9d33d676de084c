module distributor_miter
  import bht_pkg::*;
#(
    parameter int unsigned NumLanes = 1,
    parameter int unsigned Cap = 2,
    parameter int unsigned FifoDepth = 2,
    parameter int unsigned IntakeCycles = 2,
    parameter int unsigned WindowCycles = 4
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      flush_i,
    input sched_t                    sched_dist_in_i,
    input cfg_t                      sched_dist_in_cfg_i,
    input sched_t                    sched_fill_i,
    input geom_stub_t [NumLanes-1:0] geom_dist_stub_i
);

  typedef struct packed {
    logic pop_valid;
    logic [1:0] pop_index;
    logic [5:0] pop_addr;
    sector_stub_t [NumSectors-1:0][1:0] pop_stub;
    logic [NumSectors-1:0] truncated;
    logic [NumSectors-1:0][3:0] trunc_count;
  } outputs_t;

  // the fill window at the fixed delay of the schedule for these sizes
  localparam int unsigned FillDelay = IntakeCycles - (Cap + NumLanes - 1) / NumLanes + LatDistPop;

  outputs_t gold;
  outputs_t gate;

  // reset in the first cycle, the only initial value the proof relies on
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_n = rst_ni && !first_q;

  bht_distributor #(
      .NumLanes    (NumLanes),
      .Cap         (Cap),
      .FifoDepth   (FifoDepth),
      .IntakeCycles(IntakeCycles),
      .WindowCycles(WindowCycles),
      .FillDelay   (FillDelay)
  ) u_gold (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .flush_i                (flush_i),
      .sched_dist_in_i        (sched_dist_in_i),
      .sched_dist_in_cfg_i    (sched_dist_in_cfg_i),
      .sched_fill_i           (sched_fill_i),
      .geom_dist_stub_i       (geom_dist_stub_i),
      .dist_sector_pop_valid_o(gold.pop_valid),
      .dist_sector_pop_index_o(gold.pop_index),
      .dist_sector_pop_addr_o (gold.pop_addr),
      .dist_sector_pop_stub_o (gold.pop_stub),
      .dist_sector_truncated_o(gold.truncated),
      .dist_reg_trunc_o       (gold.trunc_count),
      .dist_reg_upset_o       ()
  );

  gate_bht_distributor #(
      .NumLanes    (NumLanes),
      .Cap         (Cap),
      .FifoDepth   (FifoDepth),
      .IntakeCycles(IntakeCycles),
      .WindowCycles(WindowCycles),
      .FillDelay   (FillDelay)
  ) u_gate (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .flush_i                (flush_i),
      .sched_dist_in_i        (sched_dist_in_i),
      .sched_dist_in_cfg_i    (sched_dist_in_cfg_i),
      .sched_fill_i           (sched_fill_i),
      .geom_dist_stub_i       (geom_dist_stub_i),
      .dist_sector_pop_valid_o(gate.pop_valid),
      .dist_sector_pop_index_o(gate.pop_index),
      .dist_sector_pop_addr_o (gate.pop_addr),
      .dist_sector_pop_stub_o (gate.pop_stub),
      .dist_sector_truncated_o(gate.truncated),
      .dist_reg_trunc_o       (gate.trunc_count),
      .dist_reg_upset_o       ()
  );

  // a popped stub is compared only while it is valid
  logic same;

  always_comb begin
    same = gold.pop_valid == gate.pop_valid && gold.pop_index == gate.pop_index &&
        gold.pop_addr == gate.pop_addr && gold.truncated == gate.truncated &&
        gold.trunc_count == gate.trunc_count;
    for (int sector = 0; sector < NumSectors; sector++) begin
      for (int read = 0; read < 2; read++) begin
        if (gold.pop_stub[sector][read].valid != gate.pop_stub[sector][read].valid) begin
          same = 1'b0;
        end else if (gold.pop_stub[sector][read].valid &&
                     gold.pop_stub[sector][read] != gate.pop_stub[sector][read]) begin
          same = 1'b0;
        end
      end
    end
  end

  always_comb begin
    assert (same);
  end

endmodule
