module bht_estimator_numerator
  import bht_pkg::*;
(
    input logic       clk_i,
    input logic [6:0] en_i,

    input logic [NumLayers-1:0]                    fit_mask_i,
    input logic [NumLayers-1:0][ResidualWidth-1:0] fit_residual_i,
    input logic [NumLayers-1:0][       ZWidth-1:0] fit_z_i,

    output logic        [FitDetRecipWidth-1:0] det_recip_o,
    output logic signed [      FitNaWidth-1:0] na_o,
    output logic signed [      FitNbWidth-1:0] nb_o,
    output logic signed [      FitNzWidth-1:0] nz_o,
    output logic signed [      FitNtWidth-1:0] nt_o
);

  localparam int unsigned NumPatterns = 2 ** NumLayers;
  localparam int unsigned LayerCountWidth = 3;
  localparam int unsigned S1Width = 14;
  localparam int unsigned S2Width = 24;
  localparam int unsigned DetRecipWidth = FitDetRecipWidth;
  localparam int unsigned DetRecipShift = 40;
  localparam int unsigned RyWidth = ResidualWidth + RadiusWidth;
  localparam int unsigned RzWidth = ZWidth + RadiusWidth;
  localparam int unsigned SyWidth = ResidualWidth + 3;
  localparam int unsigned SryWidth = RyWidth + 2;
  localparam int unsigned SzWidth = ZWidth + 3;
  localparam int unsigned SrzWidth = RzWidth + 2;
  localparam int unsigned NaWidth = FitNaWidth;
  localparam int unsigned NbWidth = FitNbWidth;
  localparam int unsigned NzWidth = FitNzWidth;
  localparam int unsigned NtWidth = FitNtWidth;
  localparam int unsigned HalfLayers = 4;

  // S1[F] = sum R, S2[F] = sum R^2 over the layers of pattern F
  function automatic logic [NumPatterns-1:0][S1Width-1:0] radius_sum_table();
    logic [NumPatterns-1:0][S1Width-1:0] table_r;
    for (int pattern = 0; pattern < NumPatterns; pattern++) begin
      table_r[pattern] = '0;
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (pattern[layer]) table_r[pattern] += S1Width'(LayerRadius[layer]);
      end
    end
    return table_r;
  endfunction

  function automatic logic [NumPatterns-1:0][S2Width-1:0] radius_square_sum_table();
    logic [NumPatterns-1:0][S2Width-1:0] table_r;
    for (int pattern = 0; pattern < NumPatterns; pattern++) begin
      table_r[pattern] = '0;
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (pattern[layer]) begin
          table_r[pattern] += S2Width'(LayerRadius[layer]) * S2Width'(LayerRadius[layer]);
        end
      end
    end
    return table_r;
  endfunction

  // DR[F] = round(2^40 / (n S2 - S1^2)), zero below two layers
  function automatic logic [NumPatterns-1:0][DetRecipWidth-1:0] det_recip_table();
    logic [NumPatterns-1:0][DetRecipWidth-1:0] table_r;
    longint count;
    longint sum;
    longint square_sum;
    longint det;
    for (int pattern = 0; pattern < NumPatterns; pattern++) begin
      count      = 0;
      sum        = 0;
      square_sum = 0;
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (pattern[layer]) begin
          count += 1;
          sum += longint'(LayerRadius[layer]);
          square_sum += longint'(LayerRadius[layer]) * longint'(LayerRadius[layer]);
        end
      end
      det = count * square_sum - sum * sum;
      if (count < 2) table_r[pattern] = '0;
      else table_r[pattern] = DetRecipWidth'(((longint'(2) << DetRecipShift) + det) / (2 * det));
    end
    return table_r;
  endfunction

  localparam logic [NumPatterns-1:0][S1Width-1:0] RadiusSum = radius_sum_table();
  localparam logic [NumPatterns-1:0][S2Width-1:0] RadiusSquareSum = radius_square_sum_table();
  localparam logic [NumPatterns-1:0][DetRecipWidth-1:0] DetRecip = det_recip_table();

  // stage 1, pattern tables and radius products
  logic        [LayerCountWidth-1:0]                    count_s1;
  logic        [        S1Width-1:0]                    s1_s1;
  logic        [        S2Width-1:0]                    s2_s1;
  logic        [  DetRecipWidth-1:0]                    det_recip_s1;
  logic        [      NumLayers-1:0][ResidualWidth-1:0] y_s1;
  logic        [      NumLayers-1:0][       ZWidth-1:0] z_s1;
  logic        [      NumLayers-1:0][      RyWidth-1:0] ry_s1;
  logic        [      NumLayers-1:0][      RzWidth-1:0] rz_s1;

  // stages 2 and 3, sums
  logic        [LayerCountWidth-1:0]                    count_s2;
  logic        [        S1Width-1:0]                    s1_s2;
  logic        [        S2Width-1:0]                    s2_s2;
  logic        [  DetRecipWidth-1:0]                    det_recip_s2;
  logic        [                1:0][      SyWidth-1:0] sy_half;
  logic        [                1:0][     SryWidth-1:0] sry_half;
  logic        [                1:0][      SzWidth-1:0] sz_half;
  logic        [                1:0][     SrzWidth-1:0] srz_half;
  logic        [                1:0][      SyWidth-1:0] sy_half_s2;
  logic        [                1:0][     SryWidth-1:0] sry_half_s2;
  logic        [                1:0][      SzWidth-1:0] sz_half_s2;
  logic        [                1:0][     SrzWidth-1:0] srz_half_s2;
  logic        [LayerCountWidth-1:0]                    count_s3;
  logic        [        S1Width-1:0]                    s1_s3;
  logic        [        S2Width-1:0]                    s2_s3;
  logic        [  DetRecipWidth-1:0]                    det_recip_s3;
  logic signed [        SyWidth-1:0]                    sy_s3;
  logic signed [       SryWidth-1:0]                    sry_s3;
  logic signed [        SzWidth-1:0]                    sz_s3;
  logic signed [       SrzWidth-1:0]                    srz_s3;

  // stages 4 to 6, numerator products
  logic        [                2:0][DetRecipWidth-1:0] det_recip_q;
  logic signed [          NaWidth:0]                    s2_sy_s6;
  logic signed [          NaWidth:0]                    s1_sry_s6;
  logic signed [          NbWidth:0]                    n_sry_s6;
  logic signed [          NbWidth:0]                    s1_sy_s6;
  logic signed [          NzWidth:0]                    s2_sz_s6;
  logic signed [          NzWidth:0]                    s1_srz_s6;
  logic signed [          NtWidth:0]                    n_srz_s6;
  logic signed [          NtWidth:0]                    s1_sz_s6;

  // stage 7, numerators
  logic        [  DetRecipWidth-1:0]                    det_recip_s7;
  logic signed [        NaWidth-1:0]                    na_s7;
  logic signed [        NbWidth-1:0]                    nb_s7;
  logic signed [        NzWidth-1:0]                    nz_s7;
  logic signed [        NtWidth-1:0]                    nt_s7;

  function automatic logic signed [RadiusWidth:0] radius(int layer);
    return signed'({1'b0, LayerRadius[layer]});
  endfunction

  // radius products
  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      count_s1     <= popcount7(fit_mask_i);
      s1_s1        <= RadiusSum[fit_mask_i];
      s2_s1        <= RadiusSquareSum[fit_mask_i];
      det_recip_s1 <= DetRecip[fit_mask_i];
      y_s1         <= fit_residual_i;
      z_s1         <= fit_z_i;
      for (int layer = 0; layer < NumLayers; layer++) begin
        ry_s1[layer] <= RyWidth'(signed'(fit_residual_i[layer]) * radius(layer));
        rz_s1[layer] <= RzWidth'(signed'(fit_z_i[layer]) * radius(layer));
      end
    end
  end

  // sums over the inner four and the outer three layers
  always_comb begin
    sy_half  = '0;
    sry_half = '0;
    sz_half  = '0;
    srz_half = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      sy_half[layer/HalfLayers] += SyWidth'(signed'(y_s1[layer]));
      sry_half[layer/HalfLayers] += SryWidth'(signed'(ry_s1[layer]));
      sz_half[layer/HalfLayers] += SzWidth'(signed'(z_s1[layer]));
      srz_half[layer/HalfLayers] += SrzWidth'(signed'(rz_s1[layer]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      count_s2     <= count_s1;
      s1_s2        <= s1_s1;
      s2_s2        <= s2_s1;
      det_recip_s2 <= det_recip_s1;
      sy_half_s2   <= sy_half;
      sry_half_s2  <= sry_half;
      sz_half_s2   <= sz_half;
      srz_half_s2  <= srz_half;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i[2]) begin
      count_s3     <= count_s2;
      s1_s3        <= s1_s2;
      s2_s3        <= s2_s2;
      det_recip_s3 <= det_recip_s2;
      sy_s3        <= sy_half_s2[0] + sy_half_s2[1];
      sry_s3       <= sry_half_s2[0] + sry_half_s2[1];
      sz_s3        <= sz_half_s2[0] + sz_half_s2[1];
      srz_s3       <= srz_half_s2[0] + srz_half_s2[1];
    end
  end

  // numerator products
  bht_estimator_mul #(
      .AWidth  (SyWidth),
      .BWidth  (S2Width),
      .OutWidth(NaWidth + 1)
  ) u_s2_sy (
      .clk_i    (clk_i),
      .en_i     (en_i[5:3]),
      .a_i      (sy_s3),
      .b_i      (s2_s3),
      .product_o(s2_sy_s6)
  );

  bht_estimator_mul #(
      .AWidth  (SryWidth),
      .BWidth  (S1Width),
      .OutWidth(NaWidth + 1)
  ) u_s1_sry (
      .clk_i    (clk_i),
      .en_i     (en_i[5:3]),
      .a_i      (sry_s3),
      .b_i      (s1_s3),
      .product_o(s1_sry_s6)
  );

  bht_estimator_mul #(
      .AWidth  (SryWidth),
      .BWidth  (LayerCountWidth),
      .OutWidth(NbWidth + 1)
  ) u_n_sry (
      .clk_i    (clk_i),
      .en_i     (en_i[5:3]),
      .a_i      (sry_s3),
      .b_i      (count_s3),
      .product_o(n_sry_s6)
  );

  bht_estimator_mul #(
      .AWidth  (SyWidth),
      .BWidth  (S1Width),
      .OutWidth(NbWidth + 1)
  ) u_s1_sy (
      .clk_i    (clk_i),
      .en_i     (en_i[5:3]),
      .a_i      (sy_s3),
      .b_i      (s1_s3),
      .product_o(s1_sy_s6)
  );

  bht_estimator_mul #(
      .AWidth  (SzWidth),
      .BWidth  (S2Width),
      .OutWidth(NzWidth + 1)
  ) u_s2_sz (
      .clk_i    (clk_i),
      .en_i     (en_i[5:3]),
      .a_i      (sz_s3),
      .b_i      (s2_s3),
      .product_o(s2_sz_s6)
  );

  bht_estimator_mul #(
      .AWidth  (SrzWidth),
      .BWidth  (S1Width),
      .OutWidth(NzWidth + 1)
  ) u_s1_srz (
      .clk_i    (clk_i),
      .en_i     (en_i[5:3]),
      .a_i      (srz_s3),
      .b_i      (s1_s3),
      .product_o(s1_srz_s6)
  );

  bht_estimator_mul #(
      .AWidth  (SrzWidth),
      .BWidth  (LayerCountWidth),
      .OutWidth(NtWidth + 1)
  ) u_n_srz (
      .clk_i    (clk_i),
      .en_i     (en_i[5:3]),
      .a_i      (srz_s3),
      .b_i      (count_s3),
      .product_o(n_srz_s6)
  );

  bht_estimator_mul #(
      .AWidth  (SzWidth),
      .BWidth  (S1Width),
      .OutWidth(NtWidth + 1)
  ) u_s1_sz (
      .clk_i    (clk_i),
      .en_i     (en_i[5:3]),
      .a_i      (sz_s3),
      .b_i      (s1_s3),
      .product_o(s1_sz_s6)
  );

  always_ff @(posedge clk_i) begin
    if (en_i[3]) det_recip_q[0] <= det_recip_s3;
    if (en_i[4]) det_recip_q[1] <= det_recip_q[0];
    if (en_i[5]) det_recip_q[2] <= det_recip_q[1];
  end

  // numerators, each fits one bit less than its products
  always_ff @(posedge clk_i) begin
    if (en_i[6]) begin
      det_recip_s7 <= det_recip_q[2];
      na_s7        <= NaWidth'(s2_sy_s6 - s1_sry_s6);
      nb_s7        <= NbWidth'(n_sry_s6 - s1_sy_s6);
      nz_s7        <= NzWidth'(s2_sz_s6 - s1_srz_s6);
      nt_s7        <= NtWidth'(n_srz_s6 - s1_sz_s6);
    end
  end

  assign det_recip_o = det_recip_s7;
  assign na_o        = na_s7;
  assign nb_o        = nb_s7;
  assign nz_o        = nz_s7;
  assign nt_o        = nt_s7;

endmodule
