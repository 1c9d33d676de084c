module bht_ram_1p_chk #(
    parameter  int unsigned Depth     = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk_i,
    input logic                 req_i,
    input logic [AddrWidth-1:0] addr_i
);

  address_in_range :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth)
  else $error("%m: address %0d outside depth %0d", addr_i, Depth);

endmodule

bind bht_ram_1p bht_ram_1p_chk #(.Depth(Depth)) u_chk (.*);
