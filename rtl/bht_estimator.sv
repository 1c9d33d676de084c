module bht_estimator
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
    // only the fit fields and the phi origins are used here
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

  // pipeline stages, counted from the cycle the candidate is on the read port,
  // which is two cycles after its read is issued
  localparam int unsigned StageCost = 5;
  localparam int unsigned StageSelect = 6;
  localparam int unsigned StageRegress = 16;
  localparam int unsigned StageSaturate = 17;
  localparam int unsigned StageResidual = 18;
  localparam int unsigned StageClamp = 19;
  localparam int unsigned StageSquare = 20;
  localparam int unsigned StageSquareSum = 21;
  localparam int unsigned StageChi2 = 22;
  localparam int unsigned StageGrade = 23;
  localparam int unsigned StageOut = LatEstimator - 2;

  localparam int unsigned PhiInterceptWidth = 16;
  localparam int unsigned PhiSlopeWidth = 16;
  localparam int unsigned ZInterceptWidth = 18;
  localparam int unsigned ZSlopeWidth = 17;
  localparam int unsigned SlopeShift = 10;
  localparam int unsigned TermProductWidth = PhiSlopeWidth + RadiusWidth + 1;
  localparam int unsigned TermWidth = 17;
  localparam int unsigned GainWidth = 16;
  localparam int unsigned GainShift = 19;
  localparam int unsigned GainProductWidth = PhiSlopeWidth + GainWidth + 1;
  localparam int unsigned QptTermWidth = 13;
  localparam int unsigned QptSumWidth = QptTermWidth + 1;
  localparam int unsigned QptShift = 3;
  localparam int unsigned QptOffset = (NumCols - 1) << QptShift;
  localparam int unsigned FitResidualWidth = 18;
  localparam int unsigned MagnitudeWidth = FitResidualWidth - 1;
  localparam int unsigned ClampWidth = 11;
  localparam int unsigned ClampShift = ClampWidth - 1;
  localparam int unsigned SquareWidth = 2 * ClampWidth - 1;
  localparam int unsigned SquareSumWidth = SquareWidth + 2;
  localparam int unsigned Chi2Width = 12;
  localparam int unsigned Chi2Shift = 8;
  localparam int unsigned HalfLayers = 4;
  localparam int unsigned RowCenter = NumRows / 2;
  localparam int unsigned BinHalf = 128;
  localparam int unsigned RowPitchShift = 8;
  localparam int unsigned InterceptShift = 4;

  localparam logic [TrackPhiWidth-1:0] PhiOffset = TrackPhiWidth'(BinHalf)
      - TrackPhiWidth'(RowCenter << RowPitchShift);
  localparam logic [ClampWidth-1:0] ClampMax = ClampWidth'(1 << ClampShift);

  if (StageOut != StageGrade) begin : g_latency_check
    $error("LatEstimator does not match the estimator pipeline");
  end

  typedef struct packed {
    logic valid;
    logic parity;
    logic side;
    logic [CandIndexWidth-1:0] cand;
    logic fit;
    logic reject;
  } ctl_t;

  typedef struct packed {
    logic [2:0] min_layers;
    logic [ResidualWidth-1:0] residual_cut;
    logic [Chi2Width-1:0] chi2_cut;
    logic [GainWidth-1:0] qpt_gain;
    logic [NumPhiSectors-1:0][PhiWidth-1:0] phi_origin;
  } fit_cfg_t;

  typedef struct packed {
    logic [RowWidth-1:0]   row;
    logic [ColWidth-1:0]   col;
    logic [CountWidth-1:0] count;
  } bin_info_t;

  function automatic logic signed [RadiusWidth:0] radius(int layer);
    return signed'({1'b0, LayerRadius[layer]});
  endfunction

  function automatic logic signed [Z0Width-1:0] sat_z0(logic signed [ZInterceptWidth-1:0] value);
    if (value > ZInterceptWidth'(2 ** (Z0Width - 1) - 1)) return Z0Width'(2 ** (Z0Width - 1) - 1);
    if (value < -ZInterceptWidth'(2 ** (Z0Width - 1))) return Z0Width'(-(2 ** (Z0Width - 1)));
    return value[Z0Width-1:0];
  endfunction

  function automatic logic signed [TanlWidth-1:0] sat_tanl(logic signed [ZSlopeWidth-1:0] value);
    if (value > ZSlopeWidth'(2 ** (TanlWidth - 1) - 1)) return TanlWidth'(2 ** (TanlWidth - 1) - 1);
    if (value < -ZSlopeWidth'(2 ** (TanlWidth - 1))) return TanlWidth'(-(2 ** (TanlWidth - 1)));
    return value[TanlWidth-1:0];
  endfunction

  function automatic logic signed [QptWidth-1:0] sat_qpt(logic signed [QptSumWidth-1:0] value);
    if (value > QptSumWidth'(2 ** (QptWidth - 1) - 1)) return QptWidth'(2 ** (QptWidth - 1) - 1);
    if (value < -QptSumWidth'(2 ** (QptWidth - 1))) return QptWidth'(-(2 ** (QptWidth - 1)));
    return value[QptWidth-1:0];
  endfunction

  // read sequencer
  logic read_live;
  logic [SlotWidth-1:0] read_slot;
  logic read_parity;
  ctl_t issue;
  ctl_t issue_q;
  fit_cfg_t [1:0] cfg_q;

  // control and carried fields
  ctl_t [StageOut:0] ctl_q;
  logic [StageOut:0] stage_valid;
  // verilator lint_off UNUSEDSIGNAL
  // the peak mask is not used by the fit
  candidate_t cand_bin;
  // verilator lint_on UNUSEDSIGNAL
  assoc_stub_t [1:0][NumLayers-1:0][StubsPerLayer-1:0] read_stubs;
  logic [2:0] select_layers;
  logic reject_count;
  logic reject_chi2;
  bin_info_t [StageRegress:1] bin_q;
  logic [StageRegress:StageSelect+1][NumLayers-1:0] mask_q;
  logic [StageResidual-1:StageSelect+1][NumLayers-1:0][ResidualWidth-1:0] residual_q;
  stub_id_t [StageGrade:StageSelect+1][NumLayers-1:0] stub_id_q;
  track_t [StageGrade:StageSaturate] fit_q;

  // selection and regression outputs
  logic [NumLayers-1:0] select_mask;
  logic [NumLayers-1:0][ResidualWidth-1:0] select_residual;
  logic [NumLayers-1:0][ZWidth-1:0] select_z;
  stub_id_t [NumLayers-1:0] select_stub_id;
  logic signed [PhiInterceptWidth-1:0] phi_intercept;
  logic signed [PhiSlopeWidth-1:0] phi_slope;
  logic signed [ZInterceptWidth-1:0] z_intercept;
  logic signed [ZSlopeWidth-1:0] z_slope;

  // back end
  logic [GainWidth-1:0] qpt_gain;
  logic [PhiWidth-1:0] phi_origin;
  logic signed [PhiInterceptWidth-1:0] intercept_s17;
  logic [NumLayers-1:0][TermWidth-1:0] term_s17;
  logic signed [GainProductWidth-1:0] gain_product;
  logic signed [QptTermWidth-1:0] qpt_term_s17;
  logic signed [QptSumWidth-1:0] qpt_base_s17;
  logic [TrackPhiWidth-1:0] phi_base_s17;
  logic [NumLayers-1:0][FitResidualWidth-1:0] fit_residual_s18;
  logic signed [QptSumWidth-1:0] qpt_sum_s18;
  logic [NumLayers-1:0][MagnitudeWidth-1:0] magnitude;
  logic [NumLayers-1:0][ClampWidth-1:0] clamp_s19;
  logic [NumLayers-1:0][SquareWidth-1:0] square_s20;
  logic [1:0][SquareSumWidth-1:0] square_half;
  logic [1:0][SquareSumWidth-1:0] square_half_s21;
  logic [SquareSumWidth-1:0] square_sum;
  logic [Chi2Width-1:0] chi2_s22;
  logic [Chi2Width-1:0] chi2_cut;
  logic [QualityWidth-1:0] quality;

  // read sequencer, candidate i of side j at start + 2i + j
  // busy and the held parity are not used, the control pipeline carries the parity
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

  assign issue = '{
          valid: read_live && !flush_i,
          parity: read_parity,
          side: read_slot[0],
          cand: CandIndexWidth'(read_slot[SlotWidth-1:1]),
          fit: 1'b0,
          reject: 1'b0
      };

  // The read address leaves from a flop, so candidate i of side j is read at
  // start + 2i + j + 1. The grade register drives the outputs to keep the latency.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else if (flush_i) begin
      issue_q <= '0;
    end else begin
      issue_q <= issue;
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_read
    assign line_sector_rd_parity_o[side] = issue_q.parity;
    assign line_sector_rd_cand_o[side]   = issue_q.cand;
  end

  // the tail of one event overlaps the start of the next, so the fields are kept per parity
  always_ff @(posedge clk_i) begin
    if (sched_track_i.start) begin
      cfg_q[sched_track_i.index[0]] <= '{
          min_layers: sched_track_cfg_i.min_layers,
          residual_cut: sched_track_cfg_i.residual_cut,
          chi2_cut: sched_track_cfg_i.chi2_cut,
          qpt_gain: sched_track_cfg_i.qpt_gain,
          phi_origin: sched_track_cfg_i.phi_origin
      };
    end
  end

  // side select of the read bin, the stubs are steered by copies of the side flop in the selection
  assign cand_bin = sector_line_rd_data_i[ctl_q[0].side].bin;

  for (genvar side = 0; side < 2; side++) begin : g_read_stubs
    assign read_stubs[side] = sector_line_rd_data_i[side].stubs;
  end

  // control pipeline
  assign select_layers = popcount7(select_mask);
  assign reject_count = select_layers < 3'd2
      || select_layers < cfg_q[ctl_q[StageSelect].parity].min_layers;
  assign reject_chi2 = chi2_s22 > chi2_cut;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else if (flush_i) begin
      ctl_q <= '0;
    end else begin
      ctl_q[0] <= issue_q;
      for (int stage = 1; stage <= StageOut; stage++) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
      ctl_q[1].fit <= ctl_q[0].valid && cand_bin.valid;
      if (ctl_q[StageSelect].fit && reject_count) begin
        ctl_q[StageSelect+1].fit    <= 1'b0;
        ctl_q[StageSelect+1].reject <= 1'b1;
      end
      if (ctl_q[StageChi2].fit && reject_chi2) begin
        ctl_q[StageChi2+1].fit    <= 1'b0;
        ctl_q[StageChi2+1].reject <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int stage = 0; stage <= StageOut; stage++) begin
      stage_valid[stage] = ctl_q[stage].valid;
    end
  end

  // first estimate, stub selection and residual cut
  bht_estimator_select u_select (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .en_i          (stage_valid[StageSelect-1:0]),
      .read_side_i   (issue_q.side),
      .read_stubs_i  (read_stubs),
      .residual_cut_i(cfg_q[ctl_q[StageCost-1].parity].residual_cut),
      .fit_mask_o    (select_mask),
      .fit_residual_o(select_residual),
      .fit_z_o       (select_z),
      .fit_stub_id_o (select_stub_id)
  );

  // line fits in r-phi and r-z
  bht_estimator_regress u_regress (
      .clk_i          (clk_i),
      .en_i           (stage_valid[StageRegress-1:StageSelect]),
      .fit_mask_i     (select_mask),
      .fit_residual_i (select_residual),
      .fit_z_i        (select_z),
      .phi_intercept_o(phi_intercept),
      .phi_slope_o    (phi_slope),
      .z_intercept_o  (z_intercept),
      .z_slope_o      (z_slope)
  );

  // carried fields
  always_ff @(posedge clk_i) begin
    if (stage_valid[0]) begin
      bin_q[1] <= '{row: cand_bin.row, col: cand_bin.col, count: cand_bin.count};
    end
    for (int stage = 2; stage <= StageRegress; stage++) begin
      if (stage_valid[stage-1]) bin_q[stage] <= bin_q[stage-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid[StageSelect]) begin
      mask_q[StageSelect+1]     <= select_mask;
      residual_q[StageSelect+1] <= select_residual;
      stub_id_q[StageSelect+1]  <= select_stub_id;
    end
    for (int stage = StageSelect + 2; stage <= StageRegress; stage++) begin
      if (stage_valid[stage-1]) mask_q[stage] <= mask_q[stage-1];
    end
    for (int stage = StageSelect + 2; stage < StageResidual; stage++) begin
      if (stage_valid[stage-1]) residual_q[stage] <= residual_q[stage-1];
    end
    for (int stage = StageSelect + 2; stage <= StageGrade; stage++) begin
      if (stage_valid[stage-1]) stub_id_q[stage] <= stub_id_q[stage-1];
    end
  end

  // saturation, slope terms, gain product and the bin centre
  assign qpt_gain = cfg_q[ctl_q[StageRegress].parity].qpt_gain;
  assign phi_origin = cfg_q[ctl_q[StageRegress].parity].phi_origin[ctl_q[StageRegress].side];
  assign gain_product = phi_slope * signed'({1'b0, qpt_gain});

  always_ff @(posedge clk_i) begin
    if (stage_valid[StageRegress]) begin
      fit_q[StageSaturate] <= '{
          valid: 1'b0,
          qpt: '0,
          phi0: '0,
          tanl: sat_tanl(z_slope),
          z0: sat_z0(z_intercept),
          mask: mask_q[StageRegress],
          quality: '0,
          count: bin_q[StageRegress].count
      };
      intercept_s17 <= phi_intercept;
      for (int layer = 0; layer < NumLayers; layer++) begin
        term_s17[layer] <=
            TermWidth'((TermProductWidth'(phi_slope) * radius(layer)) >>> SlopeShift);
      end
      qpt_term_s17 <= QptTermWidth'(gain_product >>> GainShift);
      qpt_base_s17 <= (QptSumWidth'(bin_q[StageRegress].col) << (QptShift + 1))
          - QptSumWidth'(QptOffset);
      phi_base_s17 <= TrackPhiWidth'(phi_origin) + PhiOffset
          + (TrackPhiWidth'(bin_q[StageRegress].row) << RowPitchShift);
    end
  end

  // fit residuals, q/pt and phi0
  always_ff @(posedge clk_i) begin
    if (stage_valid[StageSaturate]) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        fit_residual_s18[layer] <= FitResidualWidth'(signed'(residual_q[StageSaturate][layer]))
            - FitResidualWidth'(intercept_s17) - FitResidualWidth'(signed'(term_s17[layer]));
      end
      qpt_sum_s18 <= qpt_base_s17 + QptSumWidth'(qpt_term_s17);
      fit_q[StageResidual] <= fit_q[StageSaturate];
      fit_q[StageResidual].phi0 <= phi_base_s17 + TrackPhiWidth'(intercept_s17 >>> InterceptShift);
    end
  end

  // a residual of 1024 or more alone saturates chi2, so the magnitude is clamped there
  always_comb begin
    for (int layer = 0; layer < NumLayers; layer++) begin
      magnitude[layer] = MagnitudeWidth'(fit_residual_s18[layer][FitResidualWidth-1]
          ? -signed'(fit_residual_s18[layer]) : signed'(fit_residual_s18[layer]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid[StageResidual]) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (!fit_q[StageResidual].mask[layer]) clamp_s19[layer] <= '0;
        else if (magnitude[layer][MagnitudeWidth-1:ClampShift] != '0) clamp_s19[layer] <= ClampMax;
        else clamp_s19[layer] <= magnitude[layer][ClampWidth-1:0];
      end
      fit_q[StageClamp]     <= fit_q[StageResidual];
      fit_q[StageClamp].qpt <= sat_qpt(qpt_sum_s18);
    end
  end

  // chi2
  always_ff @(posedge clk_i) begin
    if (stage_valid[StageClamp]) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        square_s20[layer] <= SquareWidth'(clamp_s19[layer] * clamp_s19[layer]);
      end
      fit_q[StageSquare] <= fit_q[StageClamp];
    end
  end

  always_comb begin
    square_half = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      square_half[layer/HalfLayers] += SquareSumWidth'(square_s20[layer]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid[StageSquare]) begin
      square_half_s21       <= square_half;
      fit_q[StageSquareSum] <= fit_q[StageSquare];
    end
  end

  assign square_sum = square_half_s21[0] + square_half_s21[1];

  always_ff @(posedge clk_i) begin
    if (stage_valid[StageSquareSum]) begin
      chi2_s22 <= (square_sum >> Chi2Shift) > SquareSumWidth'({Chi2Width{1'b1}})
          ? '1 : Chi2Width'(square_sum >> Chi2Shift);
      fit_q[StageChi2] <= fit_q[StageSquareSum];
    end
  end

  // quality from the layer count and chi2
  assign chi2_cut = cfg_q[ctl_q[StageChi2].parity].chi2_cut;

  always_comb begin
    quality = popcount7(fit_q[StageChi2].mask);
    if (chi2_s22 > (chi2_cut >> 2) && quality != '0) quality -= 1'b1;
    if (chi2_s22 > (chi2_cut >> 1) && quality != '0) quality -= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid[StageChi2]) begin
      fit_q[StageGrade]         <= fit_q[StageChi2];
      fit_q[StageGrade].quality <= quality;
    end
  end

  // output
  always_comb begin
    line_merge_track_o = '{
        track: fit_q[StageOut],
        stub_id: stub_id_q[StageOut],
        sector: 3'(2 * PipeIndex) + 3'(ctl_q[StageOut].side),
        cand: ctl_q[StageOut].cand
    };
    line_merge_track_o.track.valid = ctl_q[StageOut].fit;
  end

  assign line_reg_reject_o = ctl_q[StageOut].reject;

endmodule
