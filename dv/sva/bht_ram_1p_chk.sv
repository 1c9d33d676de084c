module bht_ram_1p_chk #(
    parameter  int unsigned Depth     = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk_i,
    input logic                 req_i,
    input logic [AddrWidth-1:0] addr_i
);

  // the wrapper has no reset, so its checks wait for the first clock edges: a
  // reset input held low from time zero only resets the logic in front of it
  // at the first edge, which is also when the properties first sample
  logic [1:0] edges_q = '0;
  logic armed;

  always_ff @(posedge clk_i) begin
    if (!armed) edges_q <= edges_q + 1'b1;
  end

  assign armed = (edges_q == 2'b11);

  address_in_range :
  assert property (@(posedge clk_i) disable iff (!armed) req_i |-> 32'(addr_i) < Depth)
  else $error("%m: address %0d outside depth %0d", addr_i, Depth);

endmodule

bind bht_ram_1p bht_ram_1p_chk #(.Depth(Depth)) u_chk (.*);
