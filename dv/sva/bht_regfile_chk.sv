module bht_regfile_chk
  import bht_pkg::*;
#(
    parameter int unsigned Pairs = bht_pkg::NumPairs
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [15:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic        pready_o,
    input logic [31:0] prdata_o,
    input logic        pslverr_o,

    input logic align_reg_period_start_i,
    input logic align_reg_locked_i,
    input logic reg_align_relock_o,
    input cfg_t reg_cfg_o,
    input lut_req_t reg_geom_lut_o,
    input logic [Pairs-1:0] geom_reg_lut_ack_i,
    input logic [Pairs-1:0][WordWidth-1:0] geom_reg_lut_rdata_i,
    input logic [Pairs-1:0] geom_reg_lut_error_i,
    input logic reg_geom_scrub_o,

    input cfg_t staging_q,
    input cfg_t active_q,
    input logic pending_q,
    input logic table_op,
    input logic table_start,
    input logic [31:0] hold_q,
    input logic hold_full_q,
    input logic upset_q,
    input logic request_upset,
    input logic hold_upset,
    input logic hold_full_upset,
    input logic scrub_upset,
    input logic staging_upset,
    input logic active_upset,
    input logic pending_upset
);

  localparam int unsigned WaitWidth = $clog2(2 * Period);
  localparam int unsigned TableWaitMax = StubCycles + 4;
  localparam logic [4:0] LutPairFirst = AddrLutBase[15:11];

  // access cycles without a response
  logic [WaitWidth-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (psel_i && penable_i && !pready_o) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o)
  else $error("PSLVERR without PREADY");

  ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i)
  else $error("PREADY outside an access phase");

  read_data_only_on_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prdata_o != '0 |-> pready_o && !pwrite_i && !pslverr_o)
  else $error("read data outside a successful read");

  // a table access waits for at most the stub cycles of one event, the
  // request, the acknowledge and the two cycles of the read decoder
  response_within_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(wait_q) <= TableWaitMax)
  else $error("access waited longer than the table bound");

  setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> psel_i && penable_i)
  else $error("APB setup phase not followed by its access phase");

  access_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=>
      psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ))
  else $error("APB access changed while waiting");

  // The code word is left out where a request must stay unchanged, because an
  // upset of the held code word is corrected or reported by the pair.
  logic [LutPairWidth+LutIndexWidth:0] request_fields;

  assign request_fields = {reg_geom_lut_o.write, reg_geom_lut_o.pair, reg_geom_lut_o.index};

  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_geom_lut_o.req && !geom_reg_lut_ack_i[reg_geom_lut_o.pair] |=>
      reg_geom_lut_o.req && $stable(
      request_fields
  ))
  else $error("table request dropped or changed before its acknowledge");

  // table accesses
  logic [LutPairWidth-1:0] access_pair;
  logic [LutIndexWidth-1:0] access_entry;
  logic [WordWidth-1:0] access_rdata;
  logic [31:0] access_half;
  logic access_error;
  logic request_acked;
  logic waiting_q;
  logic [1:0] read_acked_q;

  assign access_pair   = LutPairWidth'(paddr_i[15:11] - LutPairFirst);
  assign access_entry  = paddr_i[10:3];
  assign access_rdata  = geom_reg_lut_rdata_i[access_pair];
  assign access_half   = paddr_i[2] ? access_rdata[63:32] : access_rdata[31:0];
  assign access_error  = geom_reg_lut_error_i[access_pair];
  assign request_acked = reg_geom_lut_o.req && geom_reg_lut_ack_i[reg_geom_lut_o.pair];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= psel_i && penable_i && !pready_o;
    end
  end

  // reads one and two cycles after their acknowledge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_acked_q <= '0;
    end else begin
      read_acked_q <= {read_acked_q[0], request_acked && !reg_geom_lut_o.write};
    end
  end

  request_of_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_geom_lut_o.req |-> psel_i && penable_i && table_op &&
      reg_geom_lut_o.write == pwrite_i && reg_geom_lut_o.pair == access_pair &&
      reg_geom_lut_o.index == access_entry)
  else $error("table request does not match the waiting access");

  request_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      reg_geom_lut_o.req
  ) && pwrite_i |-> reg_geom_lut_o.wcode == {ecc_check(
      {pwdata_i, hold_q}
  ), pwdata_i, hold_q})
  else $error("table write request does not carry the code word of its data and the held low word");

  request_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      reg_geom_lut_o.req
  ) |-> $past(
      psel_i && penable_i && !waiting_q
  ))
  else $error("table request raised after the first access cycle");

  request_stable_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o && reg_geom_lut_o.req |=>
      $stable(
      request_fields
  ) || $past(
      request_acked
  ))
  else $error("table request changed while PREADY was low");

  request_fields_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      table_start
  ) |-> $stable(
      request_fields
  ))
  else $error("table request fields changed without a new request");

  write_done_at_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_acked && reg_geom_lut_o.write |->
      pready_o && pslverr_o == geom_reg_lut_error_i[reg_geom_lut_o.pair])
  else $error("table write not completed with the pair's error in its acknowledge cycle");

  read_waits_for_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (request_acked && !reg_geom_lut_o.write) || read_acked_q[0] |-> !pready_o)
  else $error("table read completed before its data left the decoder");

  read_done_two_after_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_acked_q[1] |->
      pready_o && pslverr_o == access_error && prdata_o == (access_error ? '0 : access_half))
  else $error("table read not completed with the decoded data two cycles after its acknowledge");

  read_done_only_after_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pready_o && table_op && !pwrite_i |-> read_acked_q[1])
  else $error("table read completed other than two cycles after its acknowledge");

  no_request_while_decoding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_acked_q != '0 |-> !reg_geom_lut_o.req)
  else $error("table request raised while a read was in the decoder");

  // first cycle out of reset
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  register_access_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !out_of_reset_q && psel_i && penable_i && !table_op |-> pready_o)
  else $error("register access in the first cycle out of reset not completed");

  table_access_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !out_of_reset_q && psel_i && penable_i && table_op |=> reg_geom_lut_o.req)
  else $error("table access in the first cycle out of reset not requested");

  // scrub enable and holding register
  logic scrub_write;
  logic low_write;

  assign scrub_write = pready_o && pwrite_i && !pslverr_o && paddr_i[15:2] == AddrScrub[15:2];
  assign low_write   = pready_o && pwrite_i && !pslverr_o && paddr_i >= AddrLutBase && !paddr_i[2];

  scrub_from_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_write |=> reg_geom_scrub_o == $past(
      pwdata_i[0]
  ))
  else $error("SCRUB write not in effect from the next cycle");

  scrub_only_by_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      scrub_write
  ) |-> $stable(
      reg_geom_scrub_o
  ))
  else $error("scrub enable changed without a SCRUB write");

  hold_only_by_low_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(low_write) |-> $stable(hold_q))
  else $error("holding register changed without a low-word table write");

  // the full flag is set by a low-word write and cleared only by the reset
  full_by_low_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_full_q == $past(
      hold_full_q || low_write
  ))
  else $error("holding register full flag not set by a low-word table write alone");

  // Not disabled by the reset, so that a flag that the reset leaves set fails in
  // the first cycle out of reset.
  full_cleared_by_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !hold_full_q)
  else $error("holding register full flag not cleared by the reset");

  // a high-word table write with no low word since the reset
  high_write_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && pwrite_i && paddr_i >= AddrLutBase && paddr_i[2] && !hold_full_q |->
      pready_o && pslverr_o && !table_start)
  else $error("high-word table write with an empty holding register not refused at once");

  // every disagreement is registered once before it is counted
  upset_registered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upset_q == $past(
      request_upset || hold_upset || hold_full_upset || scrub_upset || staging_upset ||
      active_upset || pending_upset
  ))
  else $error("register file upset bit not the registered disagreement of its copies");

  relock_single_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_align_relock_o |=> !reg_align_relock_o)
  else $error("relock pulse longer than a cycle");

  commit_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q != $past(
      active_q
  ) |-> $past(
      align_reg_period_start_i || !align_reg_locked_i
  ))
  else $error("active set changed in the middle of an event");

  // the registered set must match the choice that the period start and the unlocked timer see
  cfg_at_period_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      align_reg_period_start_i |-> reg_cfg_o == (pending_q ? staging_q : active_q))
  else $error("set given at a period start is not the committed one");

  cfg_while_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !align_reg_locked_i |-> reg_cfg_o == active_q)
  else $error("set given while unlocked is not the active set");

endmodule

bind bht_regfile bht_regfile_chk #(.Pairs(Pairs)) u_chk (.*);
