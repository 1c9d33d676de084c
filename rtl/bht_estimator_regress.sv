module bht_estimator_regress
  import bht_pkg::*;
(
    input logic       clk_i,
    input logic [9:0] en_i,

    input logic [NumLayers-1:0]                    fit_mask_i,
    input logic [NumLayers-1:0][ResidualWidth-1:0] fit_residual_i,
    input logic [NumLayers-1:0][       ZWidth-1:0] fit_z_i,

    output logic signed [FitPhiInterceptWidth-1:0] phi_intercept_o,
    output logic signed [    FitPhiSlopeWidth-1:0] phi_slope_o,
    output logic signed [  FitZInterceptWidth-1:0] z_intercept_o,
    output logic signed [      FitZSlopeWidth-1:0] z_slope_o
);

  logic        [FitDetRecipWidth-1:0] det_recip_s7;
  logic signed [      FitNaWidth-1:0] na_s7;
  logic signed [      FitNbWidth-1:0] nb_s7;
  logic signed [      FitNzWidth-1:0] nz_s7;
  logic signed [      FitNtWidth-1:0] nt_s7;

  // pattern tables, sums, numerator products and numerators
  bht_estimator_numerator u_numerator (
      .clk_i         (clk_i),
      .en_i          (en_i[6:0]),
      .fit_mask_i    (fit_mask_i),
      .fit_residual_i(fit_residual_i),
      .fit_z_i       (fit_z_i),
      .det_recip_o   (det_recip_s7),
      .na_o          (na_s7),
      .nb_o          (nb_s7),
      .nz_o          (nz_s7),
      .nt_o          (nt_s7)
  );

  // products with DR[F] and their shifts
  bht_estimator_solve u_solve (
      .clk_i          (clk_i),
      .en_i           (en_i[9:7]),
      .det_recip_i    (det_recip_s7),
      .na_i           (na_s7),
      .nb_i           (nb_s7),
      .nz_i           (nz_s7),
      .nt_i           (nt_s7),
      .phi_intercept_o(phi_intercept_o),
      .phi_slope_o    (phi_slope_o),
      .z_intercept_o  (z_intercept_o),
      .z_slope_o      (z_slope_o)
  );

endmodule
