module bht_stub_store
  import bht_pkg::*;
#(
    parameter int unsigned Lanes = 2,
    parameter int unsigned Slots = StoreSlots,
    parameter int unsigned SlotDepth = Period,
    localparam int unsigned Depth = Slots * SlotDepth,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input logic clk_i,
    // the store holds no control state
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                                 dist_store_pop_valid_i,
    input logic         [  SchedIndexWidth-1:0] dist_store_pop_index_i,
    input logic         [$clog2(SlotDepth)-1:0] dist_store_pop_addr_i,
    input sector_stub_t [            Lanes-1:0] dist_store_pop_stub_i,

    input  logic                         assoc_store_rd_en_i,
    input  logic         [AddrWidth-1:0] assoc_store_rd_addr_i,
    output sector_stub_t [    Lanes-1:0] store_assoc_rd_data_o
);

  localparam int unsigned StubWidth = $bits(sector_stub_t);
  localparam int unsigned SlotBits = (Slots > 1) ? $clog2(Slots) : 1;

  // slot base is index * SlotDepth, a constant multiple
  logic [ SlotBits-1:0] write_slot;
  logic [AddrWidth-1:0] write_addr;

  assign write_slot = SlotBits'(dist_store_pop_index_i);
  assign write_addr = AddrWidth'(write_slot * SlotDepth) + AddrWidth'(dist_store_pop_addr_i);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    bht_ram_1r1w #(
        .Depth(Depth),
        .Width(StubWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (dist_store_pop_valid_i),
        .waddr_i(write_addr),
        .wdata_i(dist_store_pop_stub_i[lane]),
        .re_i   (assoc_store_rd_en_i),
        .raddr_i(assoc_store_rd_addr_i),
        .rdata_o(store_assoc_rd_data_o[lane])
    );
  end

endmodule
