module dist_top
  import bht_pkg::*;
#(
    parameter int unsigned NumLanes = 2,
    parameter int unsigned Cap = 4,
    parameter int unsigned FifoDepth = 2 * Cap,
    parameter int unsigned IntakeCycles = 4,
    parameter int unsigned PeriodCycles = 6
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      flush_i,
    input logic                      period_start_i,
    input cfg_t                      cfg_i,
    input geom_stub_t [NumLanes-1:0] geom_dist_stub_i,
    input stub_id_t                  watch_id_i,
    input logic                      watch_pick_i
);

  // the fill window opens when the last cap's worth of copies can first be popped
  localparam int unsigned FillAnchor = IntakeCycles - (Cap + NumLanes - 1) / NumLanes;
  localparam int unsigned FillDelay = FillAnchor + LatDistPop;
  localparam int unsigned GapWidth = $clog2(PeriodCycles + 1);

  // reset in the first cycle, the only initial value the proof relies on
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_n = rst_ni && !first_q;

  // schedule: intake starts at least a period apart, each window a fixed delay later
  logic [GapWidth-1:0] gap_q;
  logic [1:0] index_q;
  logic [FillDelay:1] fill_due_q;
  logic [FillDelay:1][1:0] fill_index_q;
  logic start;
  cfg_t cfg_q;
  sched_t sched_dist_in;
  sched_t sched_fill;

  assign start = period_start_i && gap_q == '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      gap_q      <= '0;
      index_q    <= '0;
      fill_due_q <= '0;
    end else if (flush_i) begin
      gap_q      <= '0;
      fill_due_q <= '0;
    end else begin
      if (start) begin
        gap_q   <= GapWidth'(PeriodCycles - 1);
        index_q <= index_q + 1'b1;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
      fill_due_q <= {fill_due_q[FillDelay-1:1], start};
    end
  end

  always_ff @(posedge clk_i) begin
    fill_index_q <= {fill_index_q[FillDelay-1:1], index_q};
  end

  // the stub id that the checker follows, the same in every cycle, and the free choice of event
  stub_id_t watch_id;
  stub_id_t watch_id_q;
  logic watch_pick;

  assign watch_id   = watch_id_i;
  assign watch_pick = watch_pick_i;

  always_ff @(posedge clk_i) begin
    watch_id_q <= watch_id_i;
  end

  always_comb begin
    if (!first_q) begin
      assume (watch_id_i == watch_id_q);
    end
  end

  // configuration changes only with an intake start, as the schedule hands it on
  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
  end

  always_comb begin
    if (!first_q && !sched_dist_in.start) begin
      assume (cfg_i == cfg_q);
    end
  end

  assign sched_dist_in = '{start: start && !flush_i, index: index_q};
  assign sched_fill = '{start: fill_due_q[FillDelay], index: fill_index_q[FillDelay]};

  bht_distributor #(
      .NumLanes    (NumLanes),
      .Cap         (Cap),
      .FifoDepth   (FifoDepth),
      .IntakeCycles(IntakeCycles),
      .WindowCycles(PeriodCycles),
      .FillDelay   (FillDelay)
  ) u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .flush_i                (flush_i),
      .sched_dist_in_i        (sched_dist_in),
      .sched_dist_in_cfg_i    (cfg_i),
      .sched_fill_i           (sched_fill),
      .geom_dist_stub_i       (geom_dist_stub_i),
      .dist_sector_pop_valid_o(),
      .dist_sector_pop_index_o(),
      .dist_sector_pop_addr_o (),
      .dist_sector_pop_stub_o (),
      .dist_sector_truncated_o(),
      .dist_reg_trunc_o       (),
      .dist_reg_upset_o       ()
  );

endmodule
