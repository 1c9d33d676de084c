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
    input cfg_t   sched_track_cfg_i,

    output logic        [1:0]                     line_sector_rd_parity_o,
    output logic        [1:0][CandIndexWidth-1:0] line_sector_rd_cand_o,
    input  assoc_cand_t [1:0]                     sector_line_rd_data_i,

    output track_lane_t line_merge_track_o,
    output logic        line_reg_reject_o
);

  // read data
  candidate_t [1:0] read_bin;
  assoc_stub_t [1:0][NumLayers-1:0][StubsPerLayer-1:0] read_stubs;
  logic read_side;

  // selection
  logic [5:0] select_en;
  logic [ResidualWidth-1:0] select_residual_cut;
  logic [NumLayers-1:0] select_mask;
  logic [NumLayers-1:0][ResidualWidth-1:0] select_residual;
  logic [NumLayers-1:0][ZWidth-1:0] select_z;
  stub_id_t [NumLayers-1:0] select_stub_id;

  // regression
  logic [9:0] regress_en;
  logic signed [FitPhiInterceptWidth-1:0] phi_intercept;
  logic signed [FitPhiSlopeWidth-1:0] phi_slope;
  logic signed [FitZInterceptWidth-1:0] z_intercept;
  logic signed [FitZSlopeWidth-1:0] z_slope;

  // back end
  logic [6:0] grade_en;
  logic [NumLayers-1:0] grade_mask;
  logic [RowWidth-1:0] grade_row;
  logic [ColWidth-1:0] grade_col;
  logic [CountWidth-1:0] grade_count;
  logic [NumLayers-1:0][ResidualWidth-1:0] grade_residual;
  logic [15:0] grade_qpt_gain;
  logic [PhiWidth-1:0] grade_phi_origin;
  logic [11:0] grade_chi2_cut;
  logic [11:0] grade_chi2;
  track_t grade_track;

  // output slot
  logic track_fit;
  stub_id_t [NumLayers-1:0] track_stub_id;
  logic [SectorIdWidth-1:0] track_sector;
  logic [CandIndexWidth-1:0] track_cand;

  for (genvar side = 0; side < 2; side++) begin : g_read
    assign read_bin[side]   = sector_line_rd_data_i[side].bin;
    assign read_stubs[side] = sector_line_rd_data_i[side].stubs;
  end

  // read sequencer, configuration, control pipeline and carried fields
  bht_estimator_control #(
      .PipeIndex(PipeIndex),
      .Cands    (Cands)
  ) u_control (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .flush_i                (flush_i),
      .sched_track_i          (sched_track_i),
      .sched_track_cfg_i      (sched_track_cfg_i),
      .line_sector_rd_parity_o(line_sector_rd_parity_o),
      .line_sector_rd_cand_o  (line_sector_rd_cand_o),
      .read_bin_i             (read_bin),
      .read_side_o            (read_side),
      .select_en_o            (select_en),
      .select_residual_cut_o  (select_residual_cut),
      .select_mask_i          (select_mask),
      .select_residual_i      (select_residual),
      .select_stub_id_i       (select_stub_id),
      .regress_en_o           (regress_en),
      .grade_en_o             (grade_en),
      .grade_mask_o           (grade_mask),
      .grade_row_o            (grade_row),
      .grade_col_o            (grade_col),
      .grade_count_o          (grade_count),
      .grade_residual_o       (grade_residual),
      .grade_qpt_gain_o       (grade_qpt_gain),
      .grade_phi_origin_o     (grade_phi_origin),
      .grade_chi2_cut_o       (grade_chi2_cut),
      .grade_chi2_i           (grade_chi2),
      .track_fit_o            (track_fit),
      .track_stub_id_o        (track_stub_id),
      .track_sector_o         (track_sector),
      .track_cand_o           (track_cand),
      .line_reg_reject_o      (line_reg_reject_o)
  );

  // first estimate, stub selection and residual cut
  bht_estimator_select u_select (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .en_i          (select_en),
      .read_side_i   (read_side),
      .read_stubs_i  (read_stubs),
      .residual_cut_i(select_residual_cut),
      .fit_mask_o    (select_mask),
      .fit_residual_o(select_residual),
      .fit_z_o       (select_z),
      .fit_stub_id_o (select_stub_id)
  );

  // line fits in r-phi and r-z
  bht_estimator_regress u_regress (
      .clk_i          (clk_i),
      .en_i           (regress_en),
      .fit_mask_i     (select_mask),
      .fit_residual_i (select_residual),
      .fit_z_i        (select_z),
      .phi_intercept_o(phi_intercept),
      .phi_slope_o    (phi_slope),
      .z_intercept_o  (z_intercept),
      .z_slope_o      (z_slope)
  );

  // saturation, q/pt, phi0, chi2 and quality
  bht_estimator_grade u_grade (
      .clk_i          (clk_i),
      .en_i           (grade_en),
      .phi_intercept_i(phi_intercept),
      .phi_slope_i    (phi_slope),
      .z_intercept_i  (z_intercept),
      .z_slope_i      (z_slope),
      .mask_i         (grade_mask),
      .row_i          (grade_row),
      .col_i          (grade_col),
      .count_i        (grade_count),
      .residual_i     (grade_residual),
      .qpt_gain_i     (grade_qpt_gain),
      .phi_origin_i   (grade_phi_origin),
      .chi2_cut_i     (grade_chi2_cut),
      .chi2_o         (grade_chi2),
      .track_o        (grade_track)
  );

  // the fit flag of the control pipeline stands for the valid bit of the track
  always_comb begin
    line_merge_track_o = '{
        track: grade_track,
        stub_id: track_stub_id,
        sector: track_sector,
        cand: track_cand
    };
    line_merge_track_o.track.valid = track_fit;
  end

endmodule
