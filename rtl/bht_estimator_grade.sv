module bht_estimator_grade
  import bht_pkg::*;
(
    input logic       clk_i,
    input logic [6:0] en_i,

    input logic signed [FitPhiInterceptWidth-1:0] phi_intercept_i,
    input logic signed [    FitPhiSlopeWidth-1:0] phi_slope_i,
    input logic signed [  FitZInterceptWidth-1:0] z_intercept_i,
    input logic signed [      FitZSlopeWidth-1:0] z_slope_i,

    input logic [ NumLayers-1:0]                    mask_i,
    input logic [  RowWidth-1:0]                    row_i,
    input logic [  ColWidth-1:0]                    col_i,
    input logic [CountWidth-1:0]                    count_i,
    input logic [ NumLayers-1:0][ResidualWidth-1:0] residual_i,
    input logic [          15:0]                    qpt_gain_i,
    input logic [  PhiWidth-1:0]                    phi_origin_i,
    input logic [          11:0]                    chi2_cut_i,

    output logic   [11:0] chi2_o,
    output track_t        track_o
);

  localparam int unsigned PhiInterceptWidth = FitPhiInterceptWidth;
  localparam int unsigned PhiSlopeWidth = FitPhiSlopeWidth;
  localparam int unsigned ZInterceptWidth = FitZInterceptWidth;
  localparam int unsigned ZSlopeWidth = FitZSlopeWidth;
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

  logic signed [PhiSlopeWidth-1:0] phi_slope;
  logic [GainWidth-1:0] qpt_gain;
  track_t fit_s17;
  logic signed [PhiInterceptWidth-1:0] intercept_s17;
  logic [NumLayers-1:0][TermWidth-1:0] term_s17;
  logic signed [GainProductWidth-1:0] gain_product;
  logic signed [QptTermWidth-1:0] qpt_term_s17;
  logic signed [QptSumWidth-1:0] qpt_base_s17;
  logic [TrackPhiWidth-1:0] phi_base_s17;
  track_t fit_s18;
  logic [NumLayers-1:0][FitResidualWidth-1:0] fit_residual_s18;
  logic signed [QptSumWidth-1:0] qpt_sum_s18;
  logic [NumLayers-1:0][MagnitudeWidth-1:0] magnitude;
  track_t fit_s19;
  logic [NumLayers-1:0][ClampWidth-1:0] clamp_s19;
  track_t fit_s20;
  logic [NumLayers-1:0][SquareWidth-1:0] square_s20;
  logic [1:0][SquareSumWidth-1:0] square_half;
  track_t fit_s21;
  logic [1:0][SquareSumWidth-1:0] square_half_s21;
  logic [SquareSumWidth-1:0] square_sum;
  track_t fit_s22;
  logic [Chi2Width-1:0] chi2_s22;
  logic [QualityWidth-1:0] quality;
  track_t fit_s23;

  // saturation, slope terms, gain product and the bin centre
  assign phi_slope = phi_slope_i;
  assign qpt_gain = qpt_gain_i;
  assign gain_product = phi_slope * signed'({1'b0, qpt_gain});

  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      fit_s17 <= '{
          valid: 1'b0,
          qpt: '0,
          phi0: '0,
          tanl: sat_tanl(z_slope_i),
          z0: sat_z0(z_intercept_i),
          mask: mask_i,
          quality: '0,
          count: count_i
      };
      intercept_s17 <= phi_intercept_i;
      for (int layer = 0; layer < NumLayers; layer++) begin
        term_s17[layer] <=
            TermWidth'((TermProductWidth'(phi_slope) * radius(layer)) >>> SlopeShift);
      end
      qpt_term_s17 <= QptTermWidth'(gain_product >>> GainShift);
      qpt_base_s17 <= (QptSumWidth'(col_i) << (QptShift + 1)) - QptSumWidth'(QptOffset);
      phi_base_s17 <= TrackPhiWidth'(phi_origin_i) + PhiOffset
          + (TrackPhiWidth'(row_i) << RowPitchShift);
    end
  end

  // fit residuals, q/pt and phi0
  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        fit_residual_s18[layer] <= FitResidualWidth'(signed'(residual_i[layer]))
            - FitResidualWidth'(intercept_s17) - FitResidualWidth'(signed'(term_s17[layer]));
      end
      qpt_sum_s18  <= qpt_base_s17 + QptSumWidth'(qpt_term_s17);
      fit_s18      <= fit_s17;
      fit_s18.phi0 <= phi_base_s17 + TrackPhiWidth'(intercept_s17 >>> InterceptShift);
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
    if (en_i[2]) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (!fit_s18.mask[layer]) clamp_s19[layer] <= '0;
        else if (magnitude[layer][MagnitudeWidth-1:ClampShift] != '0) clamp_s19[layer] <= ClampMax;
        else clamp_s19[layer] <= magnitude[layer][ClampWidth-1:0];
      end
      fit_s19     <= fit_s18;
      fit_s19.qpt <= sat_qpt(qpt_sum_s18);
    end
  end

  // chi2
  always_ff @(posedge clk_i) begin
    if (en_i[3]) begin
      for (int layer = 0; layer < NumLayers; layer++) begin
        square_s20[layer] <= SquareWidth'(clamp_s19[layer] * clamp_s19[layer]);
      end
      fit_s20 <= fit_s19;
    end
  end

  always_comb begin
    square_half = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      square_half[layer/HalfLayers] += SquareSumWidth'(square_s20[layer]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[4]) begin
      square_half_s21 <= square_half;
      fit_s21         <= fit_s20;
    end
  end

  assign square_sum = square_half_s21[0] + square_half_s21[1];

  always_ff @(posedge clk_i) begin
    if (en_i[5]) begin
      chi2_s22 <= (square_sum >> Chi2Shift) > SquareSumWidth'({Chi2Width{1'b1}})
          ? '1 : Chi2Width'(square_sum >> Chi2Shift);
      fit_s22 <= fit_s21;
    end
  end

  // quality from the layer count and chi2
  always_comb begin
    quality = popcount7(fit_s22.mask);
    if (chi2_s22 > (chi2_cut_i >> 2) && quality != '0) quality -= 1'b1;
    if (chi2_s22 > (chi2_cut_i >> 1) && quality != '0) quality -= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (en_i[6]) begin
      fit_s23         <= fit_s22;
      fit_s23.quality <= quality;
    end
  end

  assign chi2_o  = chi2_s22;
  assign track_o = fit_s23;

endmodule
