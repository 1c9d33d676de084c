module bht_ram_1r1w_chk #(
    parameter  int unsigned Depth     = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk_i,
    input logic                 we_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic                 re_i,
    input logic [AddrWidth-1:0] raddr_i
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

  // the macro returns undefined data here
  no_read_during_write :
  assert property (@(posedge clk_i) disable iff (!armed) !(we_i && re_i && waddr_i == raddr_i))
  else $error("%m: read and write of address %0d in one cycle", waddr_i);

  write_address_in_range :
  assert property (@(posedge clk_i) disable iff (!armed) we_i |-> 32'(waddr_i) < Depth)
  else $error("%m: write address %0d outside depth %0d", waddr_i, Depth);

  read_address_in_range :
  assert property (@(posedge clk_i) disable iff (!armed) re_i |-> 32'(raddr_i) < Depth)
  else $error("%m: read address %0d outside depth %0d", raddr_i, Depth);

endmodule

bind bht_ram_1r1w bht_ram_1r1w_chk #(.Depth(Depth)) u_chk (.*);
