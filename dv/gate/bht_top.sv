// stands in for bht_top in the testbench, around the flattened netlist of build 1-1
module bht_top
  import bht_pkg::*;
#(
  parameter bit EstimatorEnable = 1'b1,
  parameter bit VertexEnable = 1'b1
) (
  input  logic                                  clk,
  input  logic                                  rst_ni,

  input  logic [NumLinks-1:0]                   rx_valid_i,
  input  logic [NumLinks-1:0]                   rx_ctrl_i,
  input  logic [NumLinks-1:0][WordWidth-1:0]    rx_data_i,

  output logic [NumOutLinks-1:0]                tx_valid_o,
  output logic [NumOutLinks-1:0]                tx_ctrl_o,
  output logic [NumOutLinks-1:0][WordWidth-1:0] tx_data_o,

  input  logic                                  PSEL,
  input  logic                                  PENABLE,
  input  logic                                  PWRITE,
  input  logic [15:0]                           PADDR,
  input  logic [31:0]                           PWDATA,
  input  logic [3:0]                            PSTRB,
  input  logic [2:0]                            PPROT,
  output logic                                  PREADY,
  output logic [31:0]                           PRDATA,
  output logic                                  PSLVERR
);

  if (!EstimatorEnable || !VertexEnable) begin : g_build_check
    $error("bht_top: the netlist is synthesized from build 1-1 only");
  end

  bht_top_netlist u_netlist (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .rx_valid_i(rx_valid_i),
    .rx_ctrl_i (rx_ctrl_i),
    .rx_data_i (rx_data_i),
    .tx_valid_o(tx_valid_o),
    .tx_ctrl_o (tx_ctrl_o),
    .tx_data_o (tx_data_o),
    .PSEL      (PSEL),
    .PENABLE   (PENABLE),
    .PWRITE    (PWRITE),
    .PADDR     (PADDR),
    .PWDATA    (PWDATA),
    .PSTRB     (PSTRB),
    .PPROT     (PPROT),
    .PREADY    (PREADY),
    .PRDATA    (PRDATA),
    .PSLVERR   (PSLVERR)
  );

endmodule
