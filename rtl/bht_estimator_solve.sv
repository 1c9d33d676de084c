module bht_estimator_solve (
    input logic       clk_i,
    input logic [2:0] en_i,

    input logic        [24:0] det_recip_i,
    input logic signed [37:0] na_i,
    input logic signed [26:0] nb_i,
    input logic signed [39:0] nz_i,
    input logic signed [28:0] nt_i,

    output logic signed [15:0] phi_intercept_o,
    output logic signed [15:0] phi_slope_o,
    output logic signed [17:0] z_intercept_o,
    output logic signed [16:0] z_slope_o
);

  localparam int unsigned DetRecipWidth = 25;
  localparam int unsigned DetRecipShift = 40;
  localparam int unsigned PhiSlopeShift = 30;
  localparam int unsigned ZSlopeShift = 31;
  localparam int unsigned NaWidth = 38;
  localparam int unsigned NbWidth = 27;
  localparam int unsigned NzWidth = 40;
  localparam int unsigned NtWidth = 29;
  localparam int unsigned PhiInterceptWidth = 16;
  localparam int unsigned PhiSlopeWidth = 16;
  localparam int unsigned ZInterceptWidth = 18;
  localparam int unsigned ZSlopeWidth = 17;

  // products with DR[F]
  bht_estimator_mul #(
      .AWidth  (NaWidth),
      .BWidth  (DetRecipWidth),
      .Shift   (DetRecipShift),
      .OutWidth(PhiInterceptWidth)
  ) u_phi_intercept (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .a_i      (na_i),
      .b_i      (det_recip_i),
      .product_o(phi_intercept_o)
  );

  bht_estimator_mul #(
      .AWidth  (NbWidth),
      .BWidth  (DetRecipWidth),
      .Shift   (PhiSlopeShift),
      .OutWidth(PhiSlopeWidth)
  ) u_phi_slope (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .a_i      (nb_i),
      .b_i      (det_recip_i),
      .product_o(phi_slope_o)
  );

  bht_estimator_mul #(
      .AWidth  (NzWidth),
      .BWidth  (DetRecipWidth),
      .Shift   (DetRecipShift),
      .OutWidth(ZInterceptWidth)
  ) u_z_intercept (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .a_i      (nz_i),
      .b_i      (det_recip_i),
      .product_o(z_intercept_o)
  );

  bht_estimator_mul #(
      .AWidth  (NtWidth),
      .BWidth  (DetRecipWidth),
      .Shift   (ZSlopeShift),
      .OutWidth(ZSlopeWidth)
  ) u_z_slope (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .a_i      (nt_i),
      .b_i      (det_recip_i),
      .product_o(z_slope_o)
  );

endmodule
