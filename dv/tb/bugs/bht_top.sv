// stands in for bht_top in the copy of deliberate test bug T01, around the design renamed
// bht_top_core, and adds one register stage to the output links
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

  logic [NumOutLinks-1:0] core_tx_valid;
  logic [NumOutLinks-1:0] core_tx_ctrl;
  logic [NumOutLinks-1:0][WordWidth-1:0] core_tx_data;

  bht_top_core #(
    .EstimatorEnable(EstimatorEnable),
    .VertexEnable   (VertexEnable)
  ) u_core (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .rx_valid_i(rx_valid_i),
    .rx_ctrl_i (rx_ctrl_i),
    .rx_data_i (rx_data_i),
    .tx_valid_o(core_tx_valid),
    .tx_ctrl_o (core_tx_ctrl),
    .tx_data_o (core_tx_data),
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

  // extra output stage
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_o <= '0;
      tx_ctrl_o  <= '0;
      tx_data_o  <= '0;
    end else begin
      tx_valid_o <= core_tx_valid;
      tx_ctrl_o  <= core_tx_ctrl;
      tx_data_o  <= core_tx_data;
    end
  end

endmodule
