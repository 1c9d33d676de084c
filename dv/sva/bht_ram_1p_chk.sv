module bht_ram_1p_chk #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk_i,
    input logic                 req_i,
    input logic                 we_i,
    input logic [AddrWidth-1:0] addr_i,
    input logic [    Width-1:0] wdata_i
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

  // The inputs may change only in the time step of a rising edge. A change between edges, such
  // as an asynchronous clear of a flop in front of the macro, can fall inside its setup window and
  // cut a write short or send it to another entry.
  realtime edge_time;

  // the testbench's upsets of flops in front of the macro land between edges, and it sets this
  // to the time of each
  realtime upset_time = -1.0;

  // the edge time is known before the flops in front of the macro change in the same time step
  // verilator lint_off BLKSEQ
  always @(posedge clk_i) edge_time = $realtime;
  // verilator lint_on BLKSEQ

  always @(req_i or we_i or addr_i or wdata_i) begin : inputs_at_edges
    if (edges_q != '0 && $realtime != edge_time && $realtime != upset_time) begin
      $error("%m: inputs changed %0t after a rising edge, request %b write %b address %0d",
             $realtime - edge_time, req_i, we_i, addr_i);
    end
  end

endmodule

bind bht_ram_1p bht_ram_1p_chk #(
    .Depth(Depth),
    .Width(Width)
) u_chk (.*);
