module bht_dist_intake
  import bht_pkg::*;
#(
    parameter int unsigned IntakeCycles = StubCycles
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               flush_i,
    input  sched_t                             sched_dist_in_i,
    // only the sector boundaries and margins are used here
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                               sched_dist_in_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                               intake_lane_open_o,
    output dist_bounds_t                       intake_lane_bounds_s1_o,
    output logic                               intake_accept_open_s3_o,
    output logic                               intake_accept_first_s3_o,
    output logic         [SchedIndexWidth-1:0] intake_accept_number_s3_o
);

  localparam int unsigned NumBounds = NumEtaSectors - 1;
  localparam int unsigned PhiBoundWidth = PhiWidth + 2;
  localparam int unsigned EtaBoundWidth = TanlWidth + 2;

  // intake sequencer
  logic intake_open;

  // the intake ends with its last step, so only the live flag is needed
  // verilator lint_off PINCONNECTEMPTY
  bht_event_seq #(
      .Steps(IntakeCycles)
  ) u_intake_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .start_i          (sched_dist_in_i.start),
      .start_parity_i   (sched_dist_in_i.index[0]),
      .seq_busy_o       (),
      .seq_live_o       (intake_open),
      .seq_step_o       (),
      .seq_parity_o     (),
      .seq_held_parity_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // schedule index of the event, which tags its copies
  logic [SchedIndexWidth-1:0] number_q;
  logic [SchedIndexWidth-1:0] intake_number;

  assign intake_number = sched_dist_in_i.start ? sched_dist_in_i.index : number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      number_q <= '0;
    end else if (sched_dist_in_i.start) begin
      number_q <= sched_dist_in_i.index;
    end
  end

  // stage 1: event bounds
  logic open_s1;
  logic first_s1;
  logic [SchedIndexWidth-1:0] number_s1;
  dist_bounds_t bounds_s1;
  dist_bounds_t bounds_s0;

  always_comb begin
    bounds_s0.phi_upper = PhiBoundWidth'(sched_dist_in_cfg_i.phi_boundary) +
        PhiBoundWidth'(sched_dist_in_cfg_i.phi_margin);
    bounds_s0.phi_lower = PhiBoundWidth'(sched_dist_in_cfg_i.phi_boundary) -
        PhiBoundWidth'(sched_dist_in_cfg_i.phi_margin);
    for (int bound = 0; bound < NumBounds; bound++) begin
      bounds_s0.eta_lower[bound] = EtaBoundWidth'($signed(sched_dist_in_cfg_i.eta_boundary[bound]))
          - EtaBoundWidth'(sched_dist_in_cfg_i.eta_margin);
      bounds_s0.eta_upper[bound] = EtaBoundWidth'($signed(sched_dist_in_cfg_i.eta_boundary[bound]))
          + EtaBoundWidth'(sched_dist_in_cfg_i.eta_margin);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_s1   <= 1'b0;
      first_s1  <= 1'b0;
      number_s1 <= '0;
    end else if (flush_i) begin
      open_s1   <= 1'b0;
      first_s1  <= 1'b0;
      number_s1 <= '0;
    end else begin
      open_s1   <= intake_open;
      first_s1  <= sched_dist_in_i.start;
      number_s1 <= intake_number;
    end
  end

  always_ff @(posedge clk_i) begin
    if (intake_open) begin
      bounds_s1 <= bounds_s0;
    end
  end

  // stage 2
  logic open_s2;
  logic first_s2;
  logic [SchedIndexWidth-1:0] number_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_s2   <= 1'b0;
      first_s2  <= 1'b0;
      number_s2 <= '0;
    end else if (flush_i) begin
      open_s2   <= 1'b0;
      first_s2  <= 1'b0;
      number_s2 <= '0;
    end else begin
      open_s2   <= open_s1;
      first_s2  <= first_s1;
      number_s2 <= number_s1;
    end
  end

  // stage 3
  logic open_s3;
  logic first_s3;
  logic [SchedIndexWidth-1:0] number_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_s3   <= 1'b0;
      first_s3  <= 1'b0;
      number_s3 <= '0;
    end else if (flush_i) begin
      open_s3   <= 1'b0;
      first_s3  <= 1'b0;
      number_s3 <= '0;
    end else begin
      open_s3   <= open_s2;
      first_s3  <= first_s2;
      number_s3 <= number_s2;
    end
  end

  assign intake_lane_open_o        = intake_open;
  assign intake_lane_bounds_s1_o   = bounds_s1;
  assign intake_accept_open_s3_o   = open_s3;
  assign intake_accept_first_s3_o  = first_s3;
  assign intake_accept_number_s3_o = number_s3;

endmodule
