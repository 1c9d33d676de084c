module bht_estimator_solve
  import bht_pkg::*;
(
    input logic       clk_i,
    input logic [2:0] en_i,

    input logic        [FitDetRecipWidth-1:0] det_recip_i,
    input logic signed [      FitNaWidth-1:0] na_i,
    input logic signed [      FitNbWidth-1:0] nb_i,
    input logic signed [      FitNzWidth-1:0] nz_i,
    input logic signed [      FitNtWidth-1:0] nt_i,

    output logic signed [FitPhiInterceptWidth-1:0] phi_intercept_o,
    output logic signed [    FitPhiSlopeWidth-1:0] phi_slope_o,
    output logic signed [  FitZInterceptWidth-1:0] z_intercept_o,
    output logic signed [      FitZSlopeWidth-1:0] z_slope_o
);

  localparam int unsigned DetRecipShift = 40;
  localparam int unsigned PhiSlopeShift = 30;
  localparam int unsigned ZSlopeShift = 31;

  // products with DR[F]
  bht_estimator_mul #(
      .AWidth  (FitNaWidth),
      .BWidth  (FitDetRecipWidth),
      .Shift   (DetRecipShift),
      .OutWidth(FitPhiInterceptWidth)
  ) u_phi_intercept (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .a_i      (na_i),
      .b_i      (det_recip_i),
      .product_o(phi_intercept_o)
  );

  bht_estimator_mul #(
      .AWidth  (FitNbWidth),
      .BWidth  (FitDetRecipWidth),
      .Shift   (PhiSlopeShift),
      .OutWidth(FitPhiSlopeWidth)
  ) u_phi_slope (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .a_i      (nb_i),
      .b_i      (det_recip_i),
      .product_o(phi_slope_o)
  );

  bht_estimator_mul #(
      .AWidth  (FitNzWidth),
      .BWidth  (FitDetRecipWidth),
      .Shift   (DetRecipShift),
      .OutWidth(FitZInterceptWidth)
  ) u_z_intercept (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .a_i      (nz_i),
      .b_i      (det_recip_i),
      .product_o(z_intercept_o)
  );

  bht_estimator_mul #(
      .AWidth  (FitNtWidth),
      .BWidth  (FitDetRecipWidth),
      .Shift   (ZSlopeShift),
      .OutWidth(FitZSlopeWidth)
  ) u_z_slope (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .a_i      (nt_i),
      .b_i      (det_recip_i),
      .product_o(z_slope_o)
  );

endmodule
