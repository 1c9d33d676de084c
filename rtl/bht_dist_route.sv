module bht_dist_route
  import bht_pkg::*;
#(
    parameter int unsigned NumLanes = NumPairs,
    parameter int unsigned IntakeCycles = StubCycles
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         flush_i,
    input  sched_t                                       sched_dist_in_i,
    // only the sector boundaries, margins and phi origins are used here
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                                         sched_dist_in_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  geom_stub_t    [NumLanes-1:0]                 geom_dist_stub_i,
    output logic                                         route_intake_open_o,
    output logic                                         route_accept_open_s3_o,
    output logic                                         route_accept_first_s3_o,
    output logic                                         route_accept_parity_s3_o,
    output logic          [NumLanes-1:0][NumSectors-1:0] route_accept_member_s3_o,
    output dist_payload_t [NumLanes-1:0]                 route_accept_payload_s3_o
);

  localparam int unsigned NumBounds = NumEtaSectors - 1;
  localparam int unsigned PhiBoundWidth = PhiWidth + 2;
  localparam int unsigned EtaBoundWidth = TanlWidth + 2;
  localparam int unsigned ProductWidth = EtaBoundWidth + RadiusWidth + 1;
  localparam int unsigned EtaShift = TanlFrac;

  typedef struct packed {
    logic signed [PhiBoundWidth-1:0] phi_upper;
    logic signed [PhiBoundWidth-1:0] phi_lower;
    logic [NumBounds-1:0][EtaBoundWidth-1:0] eta_lower;
    logic [NumBounds-1:0][EtaBoundWidth-1:0] eta_upper;
  } bounds_t;

  // intake sequencer
  logic intake_open;
  logic intake_parity;

  // the intake ends with its last step, so only the live flag and parity are needed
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
      .seq_parity_o     (intake_parity),
      .seq_held_parity_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // stage 1: event bounds and local phi
  logic open_s1;
  logic first_s1;
  logic parity_s1;
  logic [NumLanes-1:0] valid_s1;
  dist_payload_t [NumLanes-1:0] payload_s1;
  logic [NumLanes-1:0][PhiWidth-1:0] phi_s1;
  bounds_t bounds_s1;
  bounds_t bounds_s0;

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
      parity_s1 <= 1'b0;
      valid_s1  <= '0;
    end else if (flush_i) begin
      open_s1   <= 1'b0;
      first_s1  <= 1'b0;
      parity_s1 <= 1'b0;
      valid_s1  <= '0;
    end else begin
      open_s1   <= intake_open;
      first_s1  <= sched_dist_in_i.start;
      parity_s1 <= intake_parity;
      for (int lane = 0; lane < NumLanes; lane++) begin
        valid_s1[lane] <= intake_open && geom_dist_stub_i[lane].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (intake_open) begin
      bounds_s1 <= bounds_s0;
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_s1
    geom_stub_t stub;
    dist_payload_t payload;

    assign stub = geom_dist_stub_i[lane];

    always_comb begin
      payload.link   = stub.link;
      payload.index  = stub.index;
      payload.layer  = stub.layer;
      payload.radius = stub.radius;
      payload.z      = stub.z;
      payload.col_lo = stub.col_lo;
      payload.col_hi = stub.col_hi;
      for (int phi_sector = 0; phi_sector < NumPhiSectors; phi_sector++) begin
        payload.phi_local[phi_sector] = LocalPhiWidth'(stub.phi) -
            LocalPhiWidth'(sched_dist_in_cfg_i.phi_origin[phi_sector]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (intake_open && stub.valid) begin
        payload_s1[lane] <= payload;
        phi_s1[lane] <= stub.phi;
      end
    end
  end

  // stage 2: phi membership and the eta boundary products
  logic open_s2;
  logic first_s2;
  logic parity_s2;
  logic [NumLanes-1:0] valid_s2;
  dist_payload_t [NumLanes-1:0] payload_s2;
  logic [NumLanes-1:0][NumPhiSectors-1:0] phi_member_s2;
  logic [NumLanes-1:0][NumBounds-1:0][ProductWidth-1:0] lower_product_s2;
  logic [NumLanes-1:0][NumBounds-1:0][ProductWidth-1:0] upper_product_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_s2   <= 1'b0;
      first_s2  <= 1'b0;
      parity_s2 <= 1'b0;
      valid_s2  <= '0;
    end else if (flush_i) begin
      open_s2   <= 1'b0;
      first_s2  <= 1'b0;
      parity_s2 <= 1'b0;
      valid_s2  <= '0;
    end else begin
      open_s2   <= open_s1;
      first_s2  <= first_s1;
      parity_s2 <= parity_s1;
      valid_s2  <= valid_s1;
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_s2
    logic signed [PhiBoundWidth-1:0] phi;
    logic signed [ ProductWidth-1:0] radius;

    assign phi = PhiBoundWidth'(phi_s1[lane]);
    assign radius = ProductWidth'(payload_s1[lane].radius);

    always_ff @(posedge clk_i) begin
      if (valid_s1[lane]) begin
        payload_s2[lane] <= payload_s1[lane];
        phi_member_s2[lane][0] <= phi < bounds_s1.phi_upper;
        phi_member_s2[lane][1] <= phi >= bounds_s1.phi_lower;
        for (int bound = 0; bound < NumBounds; bound++) begin
          lower_product_s2[lane][bound] <= ProductWidth'($signed(
              bounds_s1.eta_lower[bound]
          )) * radius;
          upper_product_s2[lane][bound] <= ProductWidth'($signed(
              bounds_s1.eta_upper[bound]
          )) * radius;
        end
      end
    end
  end

  // stage 3: sector membership
  logic open_s3;
  logic first_s3;
  logic parity_s3;
  dist_payload_t [NumLanes-1:0] payload_s3;
  logic [NumLanes-1:0][NumSectors-1:0] member_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_s3   <= 1'b0;
      first_s3  <= 1'b0;
      parity_s3 <= 1'b0;
    end else if (flush_i) begin
      open_s3   <= 1'b0;
      first_s3  <= 1'b0;
      parity_s3 <= 1'b0;
    end else begin
      open_s3   <= open_s2;
      first_s3  <= first_s2;
      parity_s3 <= parity_s2;
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_s3
    logic signed [ProductWidth-1:0] z_scaled;
    logic [NumBounds-1:0] above;
    logic [NumBounds-1:0] below;
    logic [NumSectors-1:0] member;

    assign z_scaled = ProductWidth'(payload_s2[lane].z) <<< EtaShift;

    always_comb begin
      for (int bound = 0; bound < NumBounds; bound++) begin
        above[bound] = z_scaled >= $signed(lower_product_s2[lane][bound]);
        below[bound] = z_scaled < $signed(upper_product_s2[lane][bound]);
      end
      for (int eta = 0; eta < NumEtaSectors; eta++) begin
        for (int phi_sector = 0; phi_sector < NumPhiSectors; phi_sector++) begin
          member[NumPhiSectors*eta+phi_sector] = valid_s2[lane] && phi_member_s2[lane][phi_sector] &&
              (eta == 0 || above[(eta == 0) ? 0 : eta-1]) &&
              (eta == NumEtaSectors - 1 || below[(eta == NumEtaSectors - 1) ? 0 : eta]);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        member_s3[lane] <= '0;
      end else if (flush_i) begin
        member_s3[lane] <= '0;
      end else begin
        member_s3[lane] <= member;
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_s2[lane]) begin
        payload_s3[lane] <= payload_s2[lane];
      end
    end
  end

  assign route_intake_open_o       = intake_open;
  assign route_accept_open_s3_o    = open_s3;
  assign route_accept_first_s3_o   = first_s3;
  assign route_accept_parity_s3_o  = parity_s3;
  assign route_accept_member_s3_o  = member_s3;
  assign route_accept_payload_s3_o = payload_s3;

endmodule
