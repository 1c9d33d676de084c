module bht_dist_lane
  import bht_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            flush_i,
    input  logic                                            intake_lane_open_i,
    input  dist_bounds_t                                    intake_lane_bounds_s1_i,
    input  logic          [NumPhiSectors-1:0][PhiWidth-1:0] sched_lane_phi_origin_i,
    input  geom_stub_t                                      geom_lane_stub_i,
    output logic          [   NumSectors-1:0]               lane_accept_member_s3_o,
    output dist_payload_t                                   lane_accept_payload_s3_o
);

  localparam int unsigned NumBounds = NumEtaSectors - 1;
  localparam int unsigned PhiBoundWidth = PhiWidth + 2;
  localparam int unsigned EtaBoundWidth = TanlWidth + 2;
  localparam int unsigned ProductWidth = EtaBoundWidth + RadiusWidth + 1;
  localparam int unsigned EtaShift = TanlFrac;

  // stage 1: local phi of both phi sectors
  geom_stub_t stub;
  dist_payload_t payload;
  logic valid_s1;
  dist_payload_t payload_s1;
  logic [PhiWidth-1:0] phi_s1;

  assign stub = geom_lane_stub_i;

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
          LocalPhiWidth'(sched_lane_phi_origin_i[phi_sector]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
    end else if (flush_i) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= intake_lane_open_i && stub.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (intake_lane_open_i && stub.valid) begin
      payload_s1 <= payload;
      phi_s1 <= stub.phi;
    end
  end

  // stage 2: phi membership and the eta boundary products
  logic valid_s2;
  dist_payload_t payload_s2;
  logic [NumPhiSectors-1:0] phi_member_s2;
  logic [NumBounds-1:0][ProductWidth-1:0] lower_product_s2;
  logic [NumBounds-1:0][ProductWidth-1:0] upper_product_s2;
  logic signed [PhiBoundWidth-1:0] phi;
  logic signed [ProductWidth-1:0] radius;

  assign phi = PhiBoundWidth'(phi_s1);
  assign radius = ProductWidth'(payload_s1.radius);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
    end else if (flush_i) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      payload_s2 <= payload_s1;
      phi_member_s2[0] <= phi < intake_lane_bounds_s1_i.phi_upper;
      phi_member_s2[1] <= phi >= intake_lane_bounds_s1_i.phi_lower;
      for (int bound = 0; bound < NumBounds; bound++) begin
        lower_product_s2[bound] <= ProductWidth'($signed(
            intake_lane_bounds_s1_i.eta_lower[bound]
        )) * radius;
        upper_product_s2[bound] <= ProductWidth'($signed(
            intake_lane_bounds_s1_i.eta_upper[bound]
        )) * radius;
      end
    end
  end

  // stage 3: sector membership
  logic signed [ProductWidth-1:0] z_scaled;
  logic [NumBounds-1:0] above;
  logic [NumBounds-1:0] below;
  logic [NumSectors-1:0] member;
  logic [NumSectors-1:0] member_s3;
  dist_payload_t payload_s3;

  assign z_scaled = ProductWidth'(payload_s2.z) <<< EtaShift;

  always_comb begin
    for (int bound = 0; bound < NumBounds; bound++) begin
      above[bound] = z_scaled >= $signed(lower_product_s2[bound]);
      below[bound] = z_scaled < $signed(upper_product_s2[bound]);
    end
    for (int eta = 0; eta < NumEtaSectors; eta++) begin
      for (int phi_sector = 0; phi_sector < NumPhiSectors; phi_sector++) begin
        member[NumPhiSectors*eta+phi_sector] = valid_s2 && phi_member_s2[phi_sector] &&
            (eta == 0 || above[(eta == 0) ? 0 : eta-1]) &&
            (eta == NumEtaSectors - 1 || below[(eta == NumEtaSectors - 1) ? 0 : eta]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_s3 <= '0;
    end else if (flush_i) begin
      member_s3 <= '0;
    end else begin
      member_s3 <= member;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      payload_s3 <= payload_s2;
    end
  end

  assign lane_accept_member_s3_o  = member_s3;
  assign lane_accept_payload_s3_o = payload_s3;

endmodule
