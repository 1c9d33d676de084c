// the assertions sample the reset that the wrapper uses asynchronously
// verilator lint_off SYNCASYNCNET
module bht_tmr_reg_chk #(
    parameter int unsigned                      Width      = 1,
    parameter logic                 [Width-1:0] ResetValue = '0,
    parameter bht_pkg::reset_mode_e             ResetMode  = bht_pkg::ResetAsync
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             we_i,
    input logic [Width-1:0] d_i,
    input logic [Width-1:0] q_o,
    input logic             upset_o,
    input logic [Width-1:0] copy0_q,
    input logic [Width-1:0] copy1_q,
    input logic [Width-1:0] copy2_q
);

  // the copies and the shadow start from random values, so the checks wait
  // for the first reset
  // verilator lint_off PROCASSINIT
  logic armed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) armed_q <= 1'b1;
  end
  // verilator lint_on PROCASSINIT

  // plain register with the same reset and write
  logic [Width-1:0] plain_q;
  logic compared;

  if (ResetMode == bht_pkg::ResetAsync) begin : g_async
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        plain_q <= ResetValue;
      end else if (we_i) begin
        plain_q <= d_i;
      end
    end

    assign compared = armed_q && rst_ni;
  end else if (ResetMode == bht_pkg::ResetSync) begin : g_sync
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        plain_q <= ResetValue;
      end else if (we_i) begin
        plain_q <= d_i;
      end
    end

    assign compared = armed_q;
  end else begin : g_none
    // without a reset the value is known only once written
    // verilator lint_off PROCASSINIT
    logic written_q = 1'b0;

    always_ff @(posedge clk_i) begin
      if (armed_q && we_i) written_q <= 1'b1;
    end
    // verilator lint_on PROCASSINIT

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        plain_q <= d_i;
      end
    end

    assign compared = written_q;
  end

  q_matches_plain :
  assert property (@(posedge clk_i) disable iff (!compared) q_o == plain_q)
  else $error("%m: q_o %h, plain register %h", q_o, plain_q);

  upset_when_copies_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      upset_o == !(copy0_q == copy1_q && copy1_q == copy2_q))
  else $error("%m: upset_o %b with copies %h %h %h", upset_o, copy0_q, copy1_q, copy2_q);

endmodule
// verilator lint_on SYNCASYNCNET

bind bht_tmr_reg bht_tmr_reg_chk #(
    .Width     (Width),
    .ResetValue(ResetValue),
    .ResetMode (ResetMode)
) u_chk (.*);
