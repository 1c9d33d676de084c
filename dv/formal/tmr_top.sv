module tmr_top #(
    parameter int unsigned          Width     = 3,
    parameter bht_pkg::reset_mode_e ResetMode = bht_pkg::ResetAsync
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        we_i,
    input logic [Width-1:0]            d_i,
    input logic [      2:0][Width-1:0] upset_i
);

  localparam logic [Width-1:0] ResetValue = Width'(64'hC3A5_0FF0_E196_3C5A);

  // reset in the first cycle
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign rst_n = rst_ni && !first_q;

  // Bit b of upset_i[c] inverts bit b of copy c at the next edge. The RTL has
  // no port for this, so tmr_upset.tcl puts the inverters on the flops.
  always_comb begin
    one_copy_per_bit :
    assume ((upset_i[0] & upset_i[1]) == '0 &&
        (upset_i[1] & upset_i[2]) == '0 && (upset_i[0] & upset_i[2]) == '0);
  end

  logic [Width-1:0] q;
  logic upset;

  bht_tmr_reg #(
      .Width     (Width),
      .ResetValue(ResetValue),
      .ResetMode (ResetMode)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .we_i   (we_i),
      .d_i    (d_i),
      .q_o    (q),
      .upset_o(upset)
  );

  // Every upset is repaired at the next edge. An asynchronous reset at that edge overrides the
  // upset, while a synchronous one loads the upset reset value.
  logic upset_q;

  always_ff @(posedge clk_i) begin
    upset_q <= |upset_i && (ResetMode != bht_pkg::ResetAsync || rst_n);
  end

  repaired_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_n) upset == upset_q);

endmodule
