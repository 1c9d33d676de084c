// the flops that feed the table port take the reset synchronously and the others asynchronously
// verilator lint_off SYNCASYNCNET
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
    input  logic                       reg_geom_scrub_i,
    input  lut_req_t                   reg_geom_lut_i,
    output logic                       geom_reg_lut_ack_o,
    output logic                       geom_reg_lut_error_o,
    output logic       [WordWidth-1:0] geom_reg_lut_rdata_o,
    output geom_ecc_t                  geom_reg_ecc_o,
    output logic                       geom_reg_upset_o
);

  localparam int unsigned LutAddrWidth = $clog2(LutDepth);
  localparam int unsigned ComputeStages = 5;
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
  localparam logic [LutAddrWidth-1:0] ScrubLast = LutAddrWidth'(LutDepth - 1);

  // lookup or configuration access
  logic stub_present;
  logic lut_lookup;
  logic lut_free;
  logic lut_config;
  logic lut_ack_q;

  assign stub_present = align_geom_lane_i.slot && align_geom_lane_i.valid &&
      align_geom_lane_i.word.valid;
  assign lut_lookup = stub_present && !flush_i;
  assign lut_free = !align_geom_lane_i.slot;

  // a request is held until its ack, so it is not served again in the ack cycle
  assign lut_config = reg_geom_lut_i.req && reg_geom_lut_i.pair == LutPairWidth'(PairIndex) &&
      !align_geom_lane_i.slot && !lut_ack_q;

  // held write data, corrected before the write
  logic [CodeWidth-1:0] config_code;
  logic config_uncorrectable;
  logic config_write;

  // a corrected word is written like a clean one
  // verilator lint_off PINCONNECTEMPTY
  bht_ecc_decode u_config_decode (
      .code_i         (reg_geom_lut_i.wcode),
      .code_o         (config_code),
      .corrected_o    (),
      .uncorrectable_o(config_uncorrectable)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign config_write = lut_config && reg_geom_lut_i.write && !config_uncorrectable;

  // pending write-back and scrub pointer
  logic writeback_valid;
  logic [LutAddrWidth-1:0] writeback_index;
  logic [CodeWidth-1:0] writeback_code_q;
  logic writeback_clean;
  logic writeback_take;
  logic writeback_write;
  logic scrub_read;
  logic [LutAddrWidth-1:0] scrub_pointer_q;

  // the held code word is checked, not corrected, so an upset of it is never written
  assign writeback_clean = ecc_check(
      writeback_code_q[WordWidth-1:0]
  ) == writeback_code_q[CodeWidth-1:WordWidth];

  assign writeback_take = lut_free && !lut_config && writeback_valid;
  assign writeback_write = writeback_take && writeback_clean;
  assign scrub_read = lut_free && !lut_config && !writeback_valid && reg_geom_scrub_i;

  // table port
  logic read_dropped;
  logic read_kept;
  logic lut_req;
  logic lut_we;
  logic [LutAddrWidth-1:0] lut_addr;
  logic [CodeWidth-1:0] lut_wcode;
  logic [CodeWidth-1:0] lut_rcode;

  // The flush is cleared by the asynchronous reset, so it stays out of the request and a flushed
  // stub still reads the table. That read is dropped from the lookup and its bookkeeping.
  assign lut_req = stub_present || config_write || (lut_config && !reg_geom_lut_i.write) ||
      writeback_write || scrub_read;
  assign lut_we = config_write || writeback_write;
  assign lut_wcode = lut_config ? config_code : writeback_code_q;
  assign read_dropped = stub_present && flush_i;
  assign read_kept = lut_req && !lut_we && !read_dropped;

  always_comb begin
    if (lut_config) begin
      lut_addr = LutAddrWidth'(reg_geom_lut_i.index);
    end else if (writeback_take) begin
      lut_addr = writeback_index;
    end else if (lut_free) begin
      lut_addr = scrub_pointer_q;
    end else begin
      lut_addr = LutAddrWidth'({align_geom_lane_i.link[0], align_geom_lane_i.word.module_id});
    end
  end

  bht_ram_1p #(
      .Depth(LutDepth),
      .Width(CodeWidth)
  ) u_lut (
      .clk_i  (clk_i),
      .req_i  (lut_req),
      .we_i   (lut_we),
      .addr_i (lut_addr),
      .wdata_i(lut_wcode),
      .rdata_o(lut_rcode)
  );

  // reads of every source
  logic read_s0;
  logic config_read_s0;
  logic [LutAddrWidth-1:0] read_index_s0;
  logic written_q;
  logic [LutAddrWidth-1:0] written_index_q;

  // Every flop that drives the table port or the write-back takes the reset synchronously or not
  // at all. An asynchronous clear would move the macro inputs inside the setup window of a write.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lut_ack_q <= 1'b0;
      read_s0   <= 1'b0;
      written_q <= 1'b0;
    end else begin
      lut_ack_q <= lut_config;
      read_s0   <= read_kept;
      written_q <= lut_we;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_read_s0 <= 1'b0;
    end else begin
      config_read_s0 <= lut_config && !reg_geom_lut_i.write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_kept) begin
      read_index_s0 <= lut_addr;
    end
    if (lut_we) begin
      written_index_q <= lut_addr;
    end
  end

  // decode of every read
  logic [CodeWidth-1:0] read_code;
  logic read_corrected;
  logic read_uncorrectable;
  logic [CodeWidth-1:0] code_s1;
  logic [LutAddrWidth-1:0] read_index_s1;
  logic found_corrected_s1;
  logic found_uncorrectable_s1;

  bht_ecc_decode u_read_decode (
      .code_i         (lut_rcode),
      .code_o         (read_code),
      .corrected_o    (read_corrected),
      .uncorrectable_o(read_uncorrectable)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      found_corrected_s1 <= 1'b0;
    end else begin
      found_corrected_s1 <= read_s0 && read_corrected;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_uncorrectable_s1 <= 1'b0;
    end else begin
      found_uncorrectable_s1 <= read_s0 && read_uncorrectable;
    end
  end

  // the index leaves the unit with the uncorrectable pulse, so it is reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_index_s1 <= '0;
    end else if (read_s0) begin
      read_index_s1 <= read_index_s0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_s0) begin
      code_s1 <= read_code;
    end
  end

  // write-back queue, cancelled by a write of its entry in the two cycles of the decode
  logic writeback_queue;
  logic writeback_cancel;
  logic writeback_valid_upset;
  logic writeback_index_upset;

  assign writeback_queue = found_corrected_s1 && !writeback_valid &&
      !(lut_we && lut_addr == read_index_s1) && !(written_q && written_index_q == read_index_s1);
  assign writeback_cancel = config_write && writeback_valid &&
      LutAddrWidth'(reg_geom_lut_i.index) == writeback_index;

  bht_tmr_reg #(
      .Width    (1),
      .ResetMode(ResetSync)
  ) u_tmr_writeback_valid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (writeback_queue || writeback_take || writeback_cancel),
      .d_i    (writeback_queue),
      .q_o    (writeback_valid),
      .upset_o(writeback_valid_upset)
  );

  // The index has no reset. It loads whenever no write-back is pending, so that a netlist
  // simulated from an unknown state knows its copies, and the upset output, soon after reset.
  bht_tmr_reg #(
      .Width    (LutAddrWidth),
      .ResetMode(ResetNone)
  ) u_tmr_writeback_index (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (!writeback_valid),
      .d_i    (read_index_s1),
      .q_o    (writeback_index),
      .upset_o(writeback_index_upset)
  );

  always_ff @(posedge clk_i) begin
    if (writeback_queue) begin
      writeback_code_q <= code_s1;
    end
  end

  // scrubber
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scrub_pointer_q <= '0;
    end else if (scrub_read) begin
      scrub_pointer_q <= scrub_pointer_q + 1'b1;
    end
  end

  // register file side
  logic lut_error_q;
  logic [WordWidth-1:0] lut_rdata_q;
  logic sweep_q;
  logic corrected_q;
  logic upset_q;

  // read data and error are held from the cycle after the ack until the next read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lut_error_q <= 1'b0;
    end else if (lut_config && reg_geom_lut_i.write) begin
      lut_error_q <= config_uncorrectable;
    end else if (config_read_s0) begin
      lut_error_q <= read_uncorrectable;
    end
  end

  always_ff @(posedge clk_i) begin
    if (config_read_s0) begin
      lut_rdata_q <= read_uncorrectable ? '0 : read_code[WordWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= 1'b0;
      corrected_q <= 1'b0;
      upset_q     <= 1'b0;
    end else begin
      sweep_q     <= scrub_read && scrub_pointer_q == ScrubLast;
      corrected_q <= writeback_write;
      upset_q     <= writeback_valid_upset || writeback_index_upset;
    end
  end

  assign geom_reg_lut_ack_o   = lut_ack_q;
  assign geom_reg_lut_error_o = lut_error_q;
  assign geom_reg_lut_rdata_o = lut_rdata_q;
  assign geom_reg_upset_o     = upset_q;

  // stage 0: table read
  logic valid_s0;
  logic [LinkIdWidth-1:0] link_s0;
  logic [SlotIndexWidth-1:0] index_s0;
  logic [StripWidth-1:0] strip_s0;
  logic [StubColumnWidth-1:0] column_s0;
  logic signed [BendWidth-1:0] bend_s0;
  logic [BendTolWidth-1:0] bend_tol_s0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= lut_lookup;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lut_lookup) begin
      link_s0     <= align_geom_lane_i.link;
      index_s0    <= align_geom_lane_i.index;
      strip_s0    <= align_geom_lane_i.word.strip;
      column_s0   <= align_geom_lane_i.word.column;
      bend_s0     <= align_geom_lane_i.word.bend;
      bend_tol_s0 <= sched_geom_cfg_i.bend_tol;
    end
  end

  // stage 1: decode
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
    end else if (flush_i) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s0) begin
      link_s1     <= link_s0;
      index_s1    <= index_s0;
      strip_s1    <= strip_s0;
      column_s1   <= column_s0;
      bend_s1     <= bend_s0;
      bend_tol_s1 <= bend_tol_s0;
    end
  end

  // stage 2: strip, column and bend products
  geom_entry_t entry;
  logic valid_s2;
  logic table_drop_s2;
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

  assign entry = geom_entry_t'(code_s1[WordWidth-1:0]);

  // a stub whose entry is uncorrectable leaves the kept stubs here
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2      <= 1'b0;
      table_drop_s2 <= 1'b0;
    end else if (flush_i) begin
      valid_s2      <= 1'b0;
      table_drop_s2 <= 1'b0;
    end else begin
      valid_s2      <= valid_s1 && !found_uncorrectable_s1;
      table_drop_s2 <= valid_s1 && found_uncorrectable_s1;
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
  logic table_drop_s3;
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
      valid_s3      <= 1'b0;
      table_drop_s3 <= 1'b0;
    end else if (flush_i) begin
      valid_s3      <= 1'b0;
      table_drop_s3 <= 1'b0;
    end else begin
      valid_s3      <= valid_s2;
      table_drop_s3 <= table_drop_s2;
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
  logic table_drop_s4;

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
      valid_s4      <= 1'b0;
      drop_s4       <= 1'b0;
      table_drop_s4 <= 1'b0;
    end else if (flush_i) begin
      valid_s4      <= 1'b0;
      drop_s4       <= 1'b0;
      table_drop_s4 <= 1'b0;
    end else begin
      valid_s4      <= valid_s3 && in_range;
      drop_s4       <= valid_s3 && !in_range;
      table_drop_s4 <= table_drop_s3;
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
  logic [DelayStages:0] table_drop_line;
  geom_stub_t [DelayStages:0] payload_line;

  assign valid_line[0] = valid_s4;
  assign drop_line[0] = drop_s4;
  assign table_drop_line[0] = table_drop_s4;
  assign payload_line[0] = payload_s4;

  for (genvar stage = 1; stage <= DelayStages; stage++) begin : g_delay
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_line[stage]      <= 1'b0;
        drop_line[stage]       <= 1'b0;
        table_drop_line[stage] <= 1'b0;
      end else if (flush_i) begin
        valid_line[stage]      <= 1'b0;
        drop_line[stage]       <= 1'b0;
        table_drop_line[stage] <= 1'b0;
      end else begin
        valid_line[stage]      <= valid_line[stage-1];
        drop_line[stage]       <= drop_line[stage-1];
        table_drop_line[stage] <= table_drop_line[stage-1];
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

  // table events, each from a flop
  assign geom_reg_ecc_o = '{
          corrected: corrected_q,
          uncorrectable: found_uncorrectable_s1,
          index: LutIndexWidth'(read_index_s1),
          drop: table_drop_line[DelayStages],
          sweep: sweep_q
      };

endmodule
// verilator lint_on SYNCASYNCNET
