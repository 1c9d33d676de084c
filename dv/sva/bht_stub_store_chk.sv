module bht_stub_store_chk
  import bht_pkg::*;
#(
    parameter int unsigned Slots = StoreSlots,
    parameter int unsigned SlotDepth = Period,
    localparam int unsigned Depth = Slots * SlotDepth,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 dist_store_pop_valid_i,
    input logic [          1:0] dist_store_pop_index_i,
    input logic [          5:0] dist_store_pop_addr_i,
    input logic                 assoc_store_rd_en_i,
    input logic [AddrWidth-1:0] assoc_store_rd_addr_i
);

  function automatic int unsigned slot_of(logic [AddrWidth-1:0] addr);
    for (int unsigned slot = 1; slot < Slots; slot++) begin
      if (32'(addr) < slot * SlotDepth) return slot - 1;
    end
    return Slots - 1;
  endfunction

  no_write_to_slot_being_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(dist_store_pop_valid_i && assoc_store_rd_en_i
        && slot_of(
      assoc_store_rd_addr_i
  ) == 32'(dist_store_pop_index_i)))
  else $error("%m: slot %0d written while it is read", dist_store_pop_index_i);

  write_slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dist_store_pop_valid_i |-> 32'(dist_store_pop_index_i) < Slots
          && 32'(dist_store_pop_addr_i) < SlotDepth)
  else $error("%m: write outside the store");

  read_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      assoc_store_rd_en_i |-> 32'(assoc_store_rd_addr_i) < Depth)
  else $error("%m: read address %0d outside the store", assoc_store_rd_addr_i);

endmodule

bind bht_stub_store bht_stub_store_chk #(
    .Slots    (Slots),
    .SlotDepth(SlotDepth)
) u_chk (.*);
