module bht_geom
  import bht_pkg::*;
#(
    parameter int unsigned PairIndex = 0,
    parameter int unsigned LutDepth  = 2 ** LutIndexWidth,
    parameter int unsigned Latency   = LatGeom
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    // the configuration is held over the whole event, so only bend_tol is sampled with each stub
    // verilator lint_off UNUSEDSIGNAL
    input  sched_t                     sched_geom_i,
    input  cfg_t                       sched_geom_cfg_i,
    input  lane_slot_t                 align_geom_lane_i,
    // verilator lint_on UNUSEDSIGNAL
    output geom_stub_t                 geom_dist_stub_o,
    output logic                       geom_reg_bend_drop_o,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                       reg_geom_scrub_i,
    input  lut_req_t                   reg_geom_lut_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       geom_reg_lut_ack_o,
    output logic                       geom_reg_lut_error_o,
    output logic       [WordWidth-1:0] geom_reg_lut_rdata_o,
    output geom_ecc_t                  geom_reg_ecc_o,
    output logic                       geom_reg_upset_o
);

  localparam int unsigned LutAddrWidth = $clog2(LutDepth);
  localparam int unsigned ComputeStages = 4;
  localparam int unsigned DelayStages = Latency - ComputeStages;
  localparam int unsigned PhiProductWidth = StripWidth + PhiPitchWidth;
  localparam int unsigned PitchFrac = 4;
  localparam int unsigned ZProductWidth = StubColumnWidth + ZPitchWidth;
  localparam int unsigned EstimateWidth = BendWidth + BendScaleWidth;
  localparam int unsigned RangeWidth = 13;
  localparam int unsigned ColRawWidth = RangeWidth - ColWidth;
  localparam int unsigned BendTolWidth = 8;
  localparam int unsigned ColumnShift = 5;
  localparam int unsigned ColumnRound = (1 << ColumnShift) - 1;
  localparam int unsigned ColumnOffset = (NumCols - 1) * (1 << ColumnShift) / 2;
  localparam logic [LayerIdWidth-1:0] LayerUnused = LayerIdWidth'(NumLayers);

  // lookup or configuration access
  logic stub_present;
  logic lut_lookup;
  logic lut_config;
  logic lut_req;
  logic lut_we;
  logic [LutAddrWidth-1:0] lut_addr;
  logic [WordWidth-1:0] lut_rdata;
  logic lut_ack_q;
  logic lut_read_q;
  logic [WordWidth-1:0] lut_rdata_q;

  assign stub_present = align_geom_lane_i.slot && align_geom_lane_i.valid &&
      align_geom_lane_i.word.valid;
  assign lut_lookup = stub_present && !flush_i;

  // a request is held until its ack, so it is not served again in the ack cycle
  assign lut_config = reg_geom_lut_i.req && reg_geom_lut_i.pair == LutPairWidth'(PairIndex) &&
      !align_geom_lane_i.slot && !lut_ack_q;

  assign lut_req = lut_lookup || lut_config;
  assign lut_we = lut_config && reg_geom_lut_i.write;
  assign lut_addr = lut_config ? LutAddrWidth'(reg_geom_lut_i.index) :
      LutAddrWidth'({align_geom_lane_i.link[0], align_geom_lane_i.word.module_id});

  bht_ram_1p #(
      .Depth(LutDepth),
      .Width(WordWidth)
  ) u_lut (
      .clk_i  (clk_i),
      .req_i  (lut_req),
      .we_i   (lut_we),
      .addr_i (lut_addr),
      .wdata_i(reg_geom_lut_i.wcode[WordWidth-1:0]),
      .rdata_o(lut_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lut_ack_q  <= 1'b0;
      lut_read_q <= 1'b0;
    end else begin
      lut_ack_q  <= lut_config;
      lut_read_q <= lut_config && !reg_geom_lut_i.write;
    end
  end

  // the macro's access time leaves too little of the period for the register file
  always_ff @(posedge clk_i) begin
    if (lut_read_q) begin
      lut_rdata_q <= lut_rdata;
    end
  end

  assign geom_reg_lut_ack_o   = lut_ack_q;
  assign geom_reg_lut_rdata_o = lut_rdata_q;
  assign geom_reg_lut_error_o = 1'b0;
  assign geom_reg_ecc_o       = '0;
  assign geom_reg_upset_o     = 1'b0;

  // stage 1: table read
  logic valid_s1;
  logic [LinkIdWidth-1:0] link_s1;
  logic [SlotIndexWidth-1:0] index_s1;
  logic [StripWidth-1:0] strip_s1;
  logic [StubColumnWidth-1:0] column_s1;
  logic signed [BendWidth-1:0] bend_s1;
  logic [BendTolWidth-1:0] bend_tol_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= lut_lookup;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lut_lookup) begin
      link_s1     <= align_geom_lane_i.link;
      index_s1    <= align_geom_lane_i.index;
      strip_s1    <= align_geom_lane_i.word.strip;
      column_s1   <= align_geom_lane_i.word.column;
      bend_s1     <= align_geom_lane_i.word.bend;
      bend_tol_s1 <= sched_geom_cfg_i.bend_tol;
    end
  end

  // stage 2: strip, column and bend products
  geom_entry_t entry;
  logic valid_s2;
  logic [LinkIdWidth-1:0] link_s2;
  logic [SlotIndexWidth-1:0] index_s2;
  logic enable_s2;
  logic [LayerIdWidth-1:0] layer_s2;
  logic [RadiusWidth-1:0] radius_s2;
  logic [PhiWidth-1:0] phi_origin_s2;
  logic signed [ZWidth-1:0] z_origin_s2;
  logic [PhiWidth-1:0] phi_step_s2;
  logic [ZProductWidth-1:0] z_product_s2;
  logic signed [EstimateWidth-1:0] estimate_s2;
  logic [BendTolWidth-1:0] bend_tol_s2;

  assign entry = geom_entry_t'(lut_rdata);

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
      link_s2 <= link_s1;
      index_s2 <= index_s1;
      enable_s2 <= entry.enable;
      layer_s2 <= entry.layer;
      radius_s2 <= entry.radius;
      phi_origin_s2 <= entry.phi_origin;
      z_origin_s2 <= entry.z_origin;
      phi_step_s2    <= PhiWidth'((PhiProductWidth'(strip_s1) * PhiProductWidth'(entry.phi_pitch)) >> PitchFrac);
      z_product_s2 <= ZProductWidth'(column_s1) * ZProductWidth'(entry.z_pitch);
      estimate_s2 <= EstimateWidth'(bend_s1) * EstimateWidth'($signed(entry.bend_scale));
      bend_tol_s2 <= bend_tol_s1;
    end
  end

  // stage 3: global phi and z, q/pt range
  logic valid_s3;
  logic [LinkIdWidth-1:0] link_s3;
  logic [SlotIndexWidth-1:0] index_s3;
  logic usable_s3;
  logic [LayerIdWidth-1:0] layer_s3;
  logic [RadiusWidth-1:0] radius_s3;
  logic [PhiWidth-1:0] phi_s3;
  logic signed [ZWidth-1:0] z_s3;
  logic signed [RangeWidth-1:0] low_s3;
  logic signed [RangeWidth-1:0] high_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3 <= 1'b0;
    end else if (flush_i) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  // the rounding constant of the lower column is folded into its sum
  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      link_s3 <= link_s2;
      index_s3 <= index_s2;
      usable_s3 <= enable_s2 && layer_s2 != LayerUnused;
      layer_s3 <= layer_s2;
      radius_s3 <= radius_s2;
      phi_s3 <= phi_origin_s2 + phi_step_s2;
      z_s3 <= z_origin_s2 + ZWidth'(z_product_s2);
      low_s3    <= RangeWidth'(estimate_s2) - RangeWidth'(bend_tol_s2) +
          RangeWidth'(ColumnOffset + ColumnRound);
      high_s3 <= RangeWidth'(estimate_s2) + RangeWidth'(bend_tol_s2) + RangeWidth'(ColumnOffset);
    end
  end

  // stage 4: column range and bend filter
  logic signed [ColRawWidth-1:0] col_lo_raw;
  logic signed [ColRawWidth-1:0] col_hi_raw;
  logic signed [ColRawWidth-1:0] col_lo;
  logic signed [ColRawWidth-1:0] col_hi;
  logic in_range;
  geom_stub_t payload_s4;
  logic valid_s4;
  logic drop_s4;

  assign col_lo_raw = ColRawWidth'(low_s3 >>> ColumnShift);
  assign col_hi_raw = ColRawWidth'(high_s3 >>> ColumnShift);
  assign col_lo = (col_lo_raw < 0) ? '0 : col_lo_raw;
  assign col_hi = (col_hi_raw > $signed(
      ColRawWidth'(NumCols - 1)
  )) ? $signed(
      ColRawWidth'(NumCols - 1)
  ) : col_hi_raw;
  assign in_range = usable_s3 && col_lo <= col_hi;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4 <= 1'b0;
      drop_s4  <= 1'b0;
    end else if (flush_i) begin
      valid_s4 <= 1'b0;
      drop_s4  <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 && in_range;
      drop_s4  <= valid_s3 && !in_range;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s3) begin
      payload_s4 <= '{
          valid: 1'b1,
          link: link_s3,
          index: index_s3,
          layer: layer_s3,
          radius: radius_s3,
          phi: phi_s3,
          z: z_s3,
          col_lo: ColWidth'(col_lo),
          col_hi: ColWidth'(col_hi)
      };
    end
  end

  // fixed delay to the distributor
  logic [DelayStages:0] valid_line;
  logic [DelayStages:0] drop_line;
  geom_stub_t [DelayStages:0] payload_line;

  assign valid_line[0] = valid_s4;
  assign drop_line[0] = drop_s4;
  assign payload_line[0] = payload_s4;

  for (genvar stage = 1; stage <= DelayStages; stage++) begin : g_delay
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_line[stage] <= 1'b0;
        drop_line[stage]  <= 1'b0;
      end else if (flush_i) begin
        valid_line[stage] <= 1'b0;
        drop_line[stage]  <= 1'b0;
      end else begin
        valid_line[stage] <= valid_line[stage-1];
        drop_line[stage]  <= drop_line[stage-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_line[stage-1]) begin
        payload_line[stage] <= payload_line[stage-1];
      end
    end
  end

  always_comb begin
    geom_dist_stub_o = payload_line[DelayStages];
    geom_dist_stub_o.valid = valid_line[DelayStages];
  end

  assign geom_reg_bend_drop_o = drop_line[DelayStages];

endmodule
