module bht_track_line
  import bht_pkg::*;
#(
    parameter int unsigned PipeIndex = 0,
    parameter int unsigned Cands = NumCands
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input sched_t sched_track_i,
    // verilator lint_off UNUSEDSIGNAL
    // only min_layers and the phi origins are used here
    input cfg_t   sched_track_cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic        [1:0]                     line_sector_rd_parity_o,
    output logic        [1:0][CandIndexWidth-1:0] line_sector_rd_cand_o,
    input  assoc_cand_t [1:0]                     sector_line_rd_data_i,

    output track_lane_t line_merge_track_o,
    output logic        line_reg_reject_o
);

  localparam int unsigned Slots = 2 * Cands;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned LayerWidth = $clog2(NumLayers);
  localparam int unsigned DiffWidth = ZWidth + 1;
  localparam int unsigned RecipWidth = 16;
  localparam int unsigned SlopeWidth = DiffWidth + RecipWidth;
  localparam int unsigned SlopeShift = RecipShift - TanlFrac;
  localparam int unsigned LeverWidth = RadiusWidth + TanlWidth + 1;
  localparam int unsigned InterceptWidth = LeverWidth + 1;
  localparam int unsigned QptShift = 3;
  localparam int unsigned QptOffset = (NumCols - 1) << QptShift;
  localparam int unsigned RowCenter = NumRows / 2;
  localparam int unsigned BinHalf = 128;
  localparam int unsigned RowPitchShift = 8;

  typedef struct packed {
    logic valid;
    logic side;
    logic [CandIndexWidth-1:0] cand;
  } ctl_t;

  localparam logic signed [SlopeWidth-1:0] TanlMax = SlopeWidth'(2 ** (TanlWidth - 1) - 1);
  localparam logic signed [SlopeWidth-1:0] TanlMin = -SlopeWidth'(2 ** (TanlWidth - 1));
  localparam logic signed [InterceptWidth-1:0] Z0Max = InterceptWidth'(2 ** (Z0Width - 1) - 1);
  localparam logic signed [InterceptWidth-1:0] Z0Min = -InterceptWidth'(2 ** (Z0Width - 1));
  localparam logic [TrackPhiWidth-1:0] PhiOffset = TrackPhiWidth'(BinHalf)
      - TrackPhiWidth'(RowCenter << RowPitchShift);

  function automatic logic signed [TanlWidth-1:0] sat_tanl(logic signed [SlopeWidth-1:0] value);
    if (value > TanlMax) return TanlMax[TanlWidth-1:0];
    if (value < TanlMin) return TanlMin[TanlWidth-1:0];
    return value[TanlWidth-1:0];
  endfunction

  function automatic logic signed [Z0Width-1:0] sat_z0(logic signed [InterceptWidth-1:0] value);
    if (value > Z0Max) return Z0Max[Z0Width-1:0];
    if (value < Z0Min) return Z0Min[Z0Width-1:0];
    return value[Z0Width-1:0];
  endfunction

  // read sequencer
  logic                                           read_live;
  logic        [    SlotWidth-1:0]                read_slot;
  logic                                           read_parity;
  ctl_t                                           issue;
  ctl_t                                           issue_q;
  logic                                           issue_parity_q;
  logic        [              2:0]                min_layers_q;
  logic        [              1:0][ PhiWidth-1:0] phi_origin_q;

  // stage 1, candidate fields
  ctl_t                                           ctl_rd_q;
  assoc_cand_t                                    cand_rd;
  logic        [    NumLayers-1:0]                mask_rd;
  logic        [   LayerWidth-1:0]                inner_rd;
  logic        [   LayerWidth-1:0]                outer_rd;
  ctl_t                                           ctl_s1;
  logic                                           cand_valid_s1;
  logic        [     RowWidth-1:0]                row_s1;
  logic        [     ColWidth-1:0]                col_s1;
  logic        [   CountWidth-1:0]                count_s1;
  logic        [    NumLayers-1:0]                mask_s1;
  logic        [   LayerWidth-1:0]                inner_s1;
  logic        [   LayerWidth-1:0]                outer_s1;
  logic signed [       ZWidth-1:0]                z_inner_s1;
  logic signed [       ZWidth-1:0]                z_outer_s1;
  logic        [TrackPhiWidth-1:0]                phi_base_s1;
  stub_id_t    [    NumLayers-1:0]                stub_id_rd;
  stub_id_t    [              5:1][NumLayers-1:0] stub_id_q;

  // stage 2, differences and bin centre
  ctl_t                                           ctl_s2;
  logic                                           keep_s2;
  logic                                           reject_s2;
  logic        [    NumLayers-1:0]                mask_s2;
  logic        [ QualityWidth-1:0]                quality_s2;
  logic        [   CountWidth-1:0]                count_s2;
  logic signed [     QptWidth-1:0]                qpt_s2;
  logic signed [TrackPhiWidth-1:0]                phi0_s2;
  logic                                           single_s2;
  logic        [   LayerWidth-1:0]                inner_s2;
  logic signed [       ZWidth-1:0]                z_inner_s2;
  logic signed [    DiffWidth-1:0]                z_diff_s2;
  logic        [   RecipWidth-1:0]                recip_s2;

  // stages 3 to 5, slope and lever arm
  ctl_t        [              5:3]                ctl_q;
  track_t                                         track_s3;
  track_t                                         track_s4;
  track_t                                         track_s5;
  logic                                           reject_s3;
  logic                                           reject_s4;
  logic                                           reject_s5;
  logic                                           single_s3;
  logic        [   LayerWidth-1:0]                inner_s3;
  logic        [   LayerWidth-1:0]                inner_s4;
  logic signed [       ZWidth-1:0]                z_inner_s3;
  logic signed [       ZWidth-1:0]                z_inner_s4;
  logic signed [       ZWidth-1:0]                z_inner_s5;
  logic signed [   SlopeWidth-1:0]                slope_s3;
  logic signed [   LeverWidth-1:0]                lever_s5;

  track_lane_t                                    track_out_q;
  logic                                           reject_out_q;

  // read sequencer, step of candidate i of side j at start + 2i + j
  // verilator lint_off PINCONNECTEMPTY
  bht_event_seq #(
      .Steps(Slots)
  ) u_read_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .start_i          (sched_track_i.start),
      .start_parity_i   (sched_track_i.index[0]),
      .seq_busy_o       (),
      .seq_live_o       (read_live),
      .seq_step_o       (read_slot),
      .seq_parity_o     (read_parity),
      .seq_held_parity_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i) begin
    if (sched_track_i.start) begin
      min_layers_q <= sched_track_cfg_i.min_layers;
      phi_origin_q <= sched_track_cfg_i.phi_origin;
    end
  end

  assign issue = '{
          valid: read_live && !flush_i,
          side: read_slot[0],
          cand: CandIndexWidth'(read_slot[SlotWidth-1:1])
      };

  // The read address leaves from a flop, so candidate i of side j is read at
  // start + 2i + j + 1. The intercept stage drives the outputs to keep LatLine.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      issue_parity_q <= 1'b0;
    end else if (flush_i) begin
      issue_q <= '0;
      issue_parity_q <= 1'b0;
    end else begin
      issue_q <= issue;
      issue_parity_q <= read_parity;
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_read
    assign line_sector_rd_parity_o[side] = issue_parity_q;
    assign line_sector_rd_cand_o[side]   = issue_q.cand;
  end

  // control pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_rd_q <= '0;
      ctl_s1   <= '0;
      ctl_s2   <= '0;
      ctl_q    <= '0;
    end else if (flush_i) begin
      ctl_rd_q <= '0;
      ctl_s1   <= '0;
      ctl_s2   <= '0;
      ctl_q    <= '0;
    end else begin
      ctl_rd_q <= issue_q;
      ctl_s1   <= ctl_rd_q;
      ctl_s2   <= ctl_s1;
      ctl_q    <= {ctl_q[4:3], ctl_s2};
    end
  end

  // innermost and outermost associated layers
  assign cand_rd = sector_line_rd_data_i[ctl_rd_q.side];

  always_comb begin
    inner_rd = '0;
    outer_rd = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      mask_rd[layer] = cand_rd.stubs[layer][0].valid || cand_rd.stubs[layer][1].valid;
    end
    for (int layer = NumLayers - 1; layer >= 0; layer--) begin
      if (mask_rd[layer]) inner_rd = LayerWidth'(layer);
    end
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (mask_rd[layer]) outer_rd = LayerWidth'(layer);
    end
  end

  // first kept stub of every layer, for the duplicate check
  always_comb begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      stub_id_rd[layer] = mask_rd[layer] ? cand_rd.stubs[layer][0].id : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    stub_id_q <= {stub_id_q[4:1], stub_id_rd};
  end

  // an empty mask gives z = 0 at both ends, so tanl and z0 are 0
  always_ff @(posedge clk_i) begin
    cand_valid_s1 <= cand_rd.bin.valid;
    row_s1        <= cand_rd.bin.row;
    col_s1        <= cand_rd.bin.col;
    count_s1      <= cand_rd.bin.count;
    mask_s1       <= mask_rd;
    inner_s1      <= inner_rd;
    outer_s1      <= outer_rd;
    z_inner_s1    <= mask_rd == '0 ? '0 : cand_rd.stubs[inner_rd][0].z;
    z_outer_s1    <= mask_rd == '0 ? '0 : cand_rd.stubs[outer_rd][0].z;
    phi_base_s1   <= TrackPhiWidth'(phi_origin_q[ctl_rd_q.side]) + PhiOffset;
  end

  // layer count, bin centre, z difference
  always_ff @(posedge clk_i) begin
    quality_s2 <= popcount7(mask_s1);
    keep_s2    <= cand_valid_s1 && (mask_s1 != '0) && popcount7(mask_s1) >= min_layers_q;
    reject_s2  <= cand_valid_s1 && ((mask_s1 == '0) || popcount7(mask_s1) < min_layers_q);
    mask_s2    <= mask_s1;
    count_s2   <= count_s1;
    qpt_s2     <= (QptWidth'(col_s1) << (QptShift + 1)) - QptWidth'(QptOffset);
    phi0_s2    <= phi_base_s1 + (TrackPhiWidth'(row_s1) << RowPitchShift);
    single_s2  <= inner_s1 == outer_s1;
    inner_s2   <= inner_s1;
    z_inner_s2 <= z_inner_s1;
    z_diff_s2  <= DiffWidth'(z_outer_s1) - DiffWidth'(z_inner_s1);
    recip_s2   <= LayerPairRecip[inner_s1][outer_s1];
  end

  // slope product
  always_ff @(posedge clk_i) begin
    slope_s3 <= z_diff_s2 * signed'({1'b0, recip_s2});
    inner_s3 <= inner_s2;
    z_inner_s3 <= z_inner_s2;
    single_s3 <= single_s2;
    reject_s3 <= reject_s2;
    track_s3 <= '{
        valid: keep_s2,
        qpt: qpt_s2,
        phi0: phi0_s2,
        tanl: '0,
        z0: '0,
        mask: mask_s2,
        quality: quality_s2,
        count: count_s2
    };
  end

  // slope saturation
  always_ff @(posedge clk_i) begin
    inner_s4    <= inner_s3;
    z_inner_s4  <= z_inner_s3;
    reject_s4   <= reject_s3;
    track_s4    <= track_s3;
    track_s4.tanl <= single_s3 ? '0 : sat_tanl(slope_s3 >>> SlopeShift);
  end

  // lever arm product
  always_ff @(posedge clk_i) begin
    lever_s5   <= signed'({1'b0, LayerRadius[inner_s4]}) * track_s4.tanl;
    z_inner_s5 <= z_inner_s4;
    reject_s5  <= reject_s4;
    track_s5   <= track_s4;
  end

  // intercept and output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_out_q  <= '0;
      reject_out_q <= 1'b0;
    end else if (flush_i) begin
      track_out_q  <= '0;
      reject_out_q <= 1'b0;
    end else begin
      track_out_q.track <= track_s5;
      track_out_q.track.valid <= ctl_q[5].valid && track_s5.valid;
      track_out_q.track.z0 <= sat_z0(
          InterceptWidth'(z_inner_s5) - InterceptWidth'(lever_s5 >>> TanlFrac)
      );
      track_out_q.stub_id <= stub_id_q[5];
      track_out_q.sector <= SectorIdWidth'(2 * PipeIndex) + SectorIdWidth'(ctl_q[5].side);
      track_out_q.cand <= ctl_q[5].cand;
      reject_out_q <= ctl_q[5].valid && reject_s5;
    end
  end

  assign line_merge_track_o = track_out_q;
  assign line_reg_reject_o  = reject_out_q;

endmodule
