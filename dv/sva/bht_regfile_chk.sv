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
    input lut_req_t reg_geom_lut_o,
    input logic [Pairs-1:0] geom_reg_lut_ack_i,

    input cfg_t active_q
);

  localparam int unsigned WaitWidth = $clog2(2 * Period);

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

  response_within_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(wait_q) <= Period)
  else $error("access waited more than one period");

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

  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_geom_lut_o.req && !geom_reg_lut_ack_i[reg_geom_lut_o.pair] |=>
      reg_geom_lut_o.req && $stable(
      reg_geom_lut_o
  ))
  else $error("table request dropped or changed before its acknowledge");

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

endmodule

bind bht_regfile bht_regfile_chk #(.Pairs(Pairs)) u_chk (.*);
