module bht_distributor
  import bht_pkg::*;
#(
    parameter int unsigned NumLanes = NumPairs,
    parameter int unsigned Cap = SectorCap,
    parameter int unsigned FifoDepth = SectorFifoDepth,
    parameter int unsigned IntakeCycles = StubCycles,
    parameter int unsigned WindowCycles = Period
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     flush_i,
    input  sched_t                                                   sched_dist_in_i,
    // only the sector boundaries, margins and phi origins are used here
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                                                     sched_dist_in_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  sched_t                                                   sched_fill_i,
    input  geom_stub_t   [        NumLanes-1:0]                      geom_dist_stub_i,
    output logic                                                     dist_sector_pop_valid_o,
    output logic         [ SchedIndexWidth-1:0]                      dist_sector_pop_index_o,
    output logic         [WindowCycleWidth-1:0]                      dist_sector_pop_addr_o,
    output sector_stub_t [      NumSectors-1:0][                1:0] dist_sector_pop_stub_o,
    output logic         [      NumSectors-1:0]                      dist_sector_truncated_o,
    output logic         [      NumSectors-1:0][TruncCountWidth-1:0] dist_reg_trunc_o
);

  localparam int unsigned NumReads = 2;
  localparam int unsigned NumBounds = NumEtaSectors - 1;
  localparam int unsigned CapWidth = $clog2(Cap + 1);
  localparam int unsigned LaneCountWidth = $clog2(NumLanes + 1);
  localparam int unsigned TruncWidth = TruncCountWidth;
  localparam int unsigned WindowWidth = $clog2(WindowCycles);
  localparam int unsigned AddrWidth = WindowCycleWidth;
  localparam int unsigned FillWidth = $clog2(FifoDepth + 1);
  localparam int unsigned PopWidth = $clog2(NumReads + 1);
  localparam int unsigned PhiBoundWidth = PhiWidth + 2;
  localparam int unsigned EtaBoundWidth = TanlWidth + 2;
  localparam int unsigned ProductWidth = EtaBoundWidth + RadiusWidth + 1;
  localparam int unsigned EtaShift = TanlFrac;

  typedef struct packed {
    logic [LinkIdWidth-1:0] link;
    logic [SlotIndexWidth-1:0] index;
    logic [LayerIdWidth-1:0] layer;
    logic [RadiusWidth-1:0] radius;
    logic signed [ZWidth-1:0] z;
    logic [ColWidth-1:0] col_lo;
    logic [ColWidth-1:0] col_hi;
    logic [NumPhiSectors-1:0][LocalPhiWidth-1:0] phi_local;
  } payload_t;

  typedef struct packed {
    logic signed [PhiBoundWidth-1:0] phi_upper;
    logic signed [PhiBoundWidth-1:0] phi_lower;
    logic [NumBounds-1:0][EtaBoundWidth-1:0] eta_lower;
    logic [NumBounds-1:0][EtaBoundWidth-1:0] eta_upper;
  } bounds_t;

  typedef struct packed {
    logic parity;
    logic [LinkIdWidth-1:0] link;
    logic [SlotIndexWidth-1:0] index;
    logic [LayerIdWidth-1:0] layer;
    logic [RadiusWidth-1:0] radius;
    logic signed [LocalPhiWidth-1:0] phi;
    logic signed [ZWidth-1:0] z;
    logic [ColWidth-1:0] col_lo;
    logic [ColWidth-1:0] col_hi;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);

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
  payload_t [NumLanes-1:0] payload_s1;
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
    payload_t   payload;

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
  payload_t [NumLanes-1:0] payload_s2;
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
  payload_t [NumLanes-1:0] payload_s3;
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

  // fill window
  logic window_live;
  logic window_open;
  logic [WindowWidth-1:0] window_cycle;
  logic window_parity;
  logic [SchedIndexWidth-1:0] window_index_q;
  logic [SchedIndexWidth-1:0] window_index;

  // the pop address and index show between windows and return to zero on a flush
  // verilator lint_off PINCONNECTEMPTY
  bht_event_seq #(
      .Steps       (WindowCycles),
      .ClearOnFlush(1'b1)
  ) u_window_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .start_i          (sched_fill_i.start),
      .start_parity_i   (sched_fill_i.index[0]),
      .seq_busy_o       (),
      .seq_live_o       (window_live),
      .seq_step_o       (window_cycle),
      .seq_parity_o     (window_parity),
      .seq_held_parity_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign window_open  = window_live && !flush_i;
  assign window_index = sched_fill_i.start ? sched_fill_i.index : window_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_index_q <= '0;
    end else if (flush_i) begin
      window_index_q <= '0;
    end else if (sched_fill_i.start) begin
      window_index_q <= sched_fill_i.index;
    end
  end

  assign dist_sector_pop_valid_o = window_open;
  assign dist_sector_pop_index_o = window_index;
  assign dist_sector_pop_addr_o  = AddrWidth'(window_cycle);

  // per-sector acceptance, fifo and pop
  logic   [NumSectors-1:0][ NumLanes-1:0] sector_accepted;
  logic   [NumSectors-1:0][FillWidth-1:0] sector_fill;
  logic   [NumSectors-1:0][ PopWidth-1:0] sector_pop_count;
  entry_t [NumSectors-1:0][ NumReads-1:0] sector_head;
  logic   [NumSectors-1:0][ NumReads-1:0] head_parity;

  for (genvar sector = 0; sector < NumSectors; sector++) begin : g_sector
    localparam int unsigned PhiSector = sector % NumPhiSectors;

    logic [CapWidth-1:0] accepted_q;
    logic [CapWidth-1:0] accepted_d;
    logic [CapWidth-1:0] taken;
    logic [CapWidth-1:0] room;
    logic [NumLanes-1:0][LaneCountWidth-1:0] prefix;
    logic [LaneCountWidth-1:0] offered_count;
    logic [LaneCountWidth-1:0] accepted_count;
    logic [TruncWidth-1:0] trunc_count_q;
    logic [1:0] trunc_flag_q;
    logic [1:0] trunc_flag_d;
    logic [NumLanes-1:0][EntryWidth-1:0] write_data;
    logic [NumReads-1:0][EntryWidth-1:0] head_data;
    logic [NumReads-1:0] pop;

    // first copies of the event up to the cap
    assign taken = first_s3 ? '0 : accepted_q;
    assign room  = CapWidth'(Cap) - taken;

    // each lane counts the member lanes below it on its own, to keep the adders parallel
    always_comb begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        prefix[lane] = '0;
        for (int lower = 0; lower < lane; lower++) begin
          prefix[lane] = prefix[lane] + LaneCountWidth'(member_s3[lower][sector]);
        end
        sector_accepted[sector][lane] = member_s3[lane][sector] && 32'(prefix[lane]) < 32'(room);
      end
      offered_count  = prefix[NumLanes-1] + LaneCountWidth'(member_s3[NumLanes-1][sector]);
      accepted_count = (32'(offered_count) < 32'(room)) ? offered_count : LaneCountWidth'(room);
    end

    assign accepted_d = taken + CapWidth'(accepted_count);

    always_comb begin
      trunc_flag_d = trunc_flag_q;
      if (first_s3) begin
        trunc_flag_d[parity_s3] = 1'b0;
      end
      if (offered_count != accepted_count) begin
        trunc_flag_d[parity_s3] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        accepted_q    <= '0;
        trunc_flag_q  <= '0;
        trunc_count_q <= '0;
      end else if (flush_i) begin
        accepted_q    <= '0;
        trunc_flag_q  <= '0;
        trunc_count_q <= '0;
      end else begin
        if (open_s3) begin
          accepted_q   <= accepted_d;
          trunc_flag_q <= trunc_flag_d;
        end
        trunc_count_q <= TruncWidth'(offered_count - accepted_count);
      end
    end

    // local frame of this sector
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_write
      entry_t entry;
      assign entry = '{
              parity: parity_s3,
              link: payload_s3[lane].link,
              index: payload_s3[lane].index,
              layer: payload_s3[lane].layer,
              radius: payload_s3[lane].radius,
              phi: payload_s3[lane].phi_local[PhiSector],
              z: payload_s3[lane].z,
              col_lo: payload_s3[lane].col_lo,
              col_hi: payload_s3[lane].col_hi
          };
      assign write_data[lane] = entry;
    end

    bht_sector_fifo #(
        .Depth   (FifoDepth),
        .NumWrite(NumLanes),
        .NumRead (NumReads),
        .Width   (EntryWidth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .wr_valid_i (sector_accepted[sector]),
        .wr_data_i  (write_data),
        .wr_offset_i(prefix),
        .pop_count_i(sector_pop_count[sector]),
        .head_data_o(head_data),
        .fill_o     (sector_fill[sector])
    );

    // only entries of the window's event leave
    always_comb begin
      logic earlier;
      earlier = window_open;
      for (int read = 0; read < NumReads; read++) begin
        sector_head[sector][read] = entry_t'(head_data[read]);
        head_parity[sector][read] = sector_head[sector][read].parity;
        pop[read] = earlier && sector_fill[sector] > FillWidth'(read) &&
            head_parity[sector][read] == window_parity;
        earlier = pop[read];
      end
    end

    always_comb begin
      sector_pop_count[sector] = '0;
      for (int read = 0; read < NumReads; read++) begin
        sector_pop_count[sector] = sector_pop_count[sector] + PopWidth'(pop[read]);
      end
    end

    for (genvar read = 0; read < NumReads; read++) begin : g_pop
      assign dist_sector_pop_stub_o[sector][read] = '{
              valid: pop[read],
              link: sector_head[sector][read].link,
              index: sector_head[sector][read].index,
              layer: sector_head[sector][read].layer,
              radius: sector_head[sector][read].radius,
              phi: sector_head[sector][read].phi,
              z: sector_head[sector][read].z,
              col_lo: sector_head[sector][read].col_lo,
              col_hi: sector_head[sector][read].col_hi
          };
    end

    assign dist_sector_truncated_o[sector] = trunc_flag_q[window_parity];
    assign dist_reg_trunc_o[sector] = trunc_count_q;
  end

endmodule
