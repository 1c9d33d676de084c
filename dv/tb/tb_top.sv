interface bht_tb_if (
    input logic clk
);
  import bht_pkg::*;
  logic rst_ni;
  logic [NumLinks-1:0] rx_valid;
  logic [NumLinks-1:0] rx_ctrl;
  logic [NumLinks-1:0][WordWidth-1:0] rx_data;
  logic [NumOutLinks-1:0] tx_valid;
  logic [NumOutLinks-1:0] tx_ctrl;
  logic [NumOutLinks-1:0][WordWidth-1:0] tx_data;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
endinterface

module tb_top #(
    parameter bit EstimatorEnable = 1'b1,
    parameter bit VertexEnable = 1'b1
);
  import bht_tb_pkg::*;

  logic clk = 1'b0;

  // 80 MHz, 10 time units a cycle
  always #5 clk = ~clk;

  bht_tb_if tb_if (.clk(clk));
  bht_upset_if upset_if (.clk(clk));

  bht_top #(
      .EstimatorEnable(EstimatorEnable),
      .VertexEnable   (VertexEnable)
  ) u_dut (
      .clk       (clk),
      .rst_ni    (tb_if.rst_ni),
      .rx_valid_i(tb_if.rx_valid),
      .rx_ctrl_i (tb_if.rx_ctrl),
      .rx_data_i (tb_if.rx_data),
      .tx_valid_o(tb_if.tx_valid),
      .tx_ctrl_o (tb_if.tx_ctrl),
      .tx_data_o (tb_if.tx_data),
      .PSEL      (tb_if.psel),
      .PENABLE   (tb_if.penable),
      .PWRITE    (tb_if.pwrite),
      .PADDR     (tb_if.paddr),
      .PWDATA    (tb_if.pwdata),
      .PSTRB     (tb_if.pstrb),
      .PPROT     (tb_if.pprot),
      .PREADY    (tb_if.pready),
      .PRDATA    (tb_if.prdata),
      .PSLVERR   (tb_if.pslverr)
  );

  initial begin
    bht_env  env;
    bht_test test;
    string   name;
    // a falling edge before the first clock edge, so the asynchronous reset acts at once
    tb_if.rst_ni = 1'b1;
    tb_if.rx_valid = '0;
    tb_if.psel = 1'b0;
    tb_if.penable = 1'b0;
    #1 tb_if.rst_ni = 1'b0;
    if (!FullSize && !ReducedSize)
      $fatal(1, "the testbench runs at the full and reduced size only");
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    env = new(tb_if, EstimatorEnable, VertexEnable);
    env.upset = upset_if;
    test = create_test(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    $display("test %s, build with estimator %0d, vertex %0d", name, EstimatorEnable, VertexEnable);
    env.run();
    test.run();
    env.finish();
  end

endmodule
