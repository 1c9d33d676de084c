// the assertions sample the reset that the unit uses asynchronously
// verilator lint_off SYNCASYNCNET
module bht_event_timer_chk
  import bht_pkg::*;
#(
    parameter int unsigned Links = NumLinks,
    parameter int unsigned Stubs = StubsPerFrame,
    parameter int unsigned Skew  = SkewBudget
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic [              Links-1:0] rx_timer_header_i,
    input logic [              Links-1:0] reg_timer_enable_i,
    input logic                           reg_timer_relock_i,
    input logic                           timer_period_start_o,
    input logic                           timer_flush_o,
    input logic                           timer_locked_o,
    input logic                           timer_lock_o,
    input logic [$clog2(2*(Stubs+2))-1:0] phase_q
);

  localparam int unsigned FramePeriod = 2 * (Stubs + 2);
  localparam int unsigned LockDelay = 2 * Skew + 1;
  localparam int unsigned SinceWidth = $clog2(FramePeriod + 2);

  // previous cycle, and headers while unlocked back to the lock decision
  logic relock_q;
  logic flush_q;
  logic [LockDelay:1] header_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      relock_q <= 1'b0;
      flush_q  <= 1'b0;
      header_q <= '0;
    end else begin
      relock_q <= reg_timer_relock_i;
      flush_q  <= timer_flush_o;
      header_q <= {header_q[LockDelay-1:1], |(rx_timer_header_i & reg_timer_enable_i)};
    end
  end

  // cycles since the lock and since the last period start, while locked
  logic [SinceWidth-1:0] since_lock_q;
  logic [SinceWidth-1:0] since_start_q;
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_lock_q  <= '0;
      since_start_q <= '0;
      started_q     <= 1'b0;
    end else if (!timer_locked_o) begin
      since_lock_q  <= '0;
      since_start_q <= '0;
      started_q     <= 1'b0;
    end else begin
      if (since_lock_q != SinceWidth'(FramePeriod + 1)) begin
        since_lock_q <= since_lock_q + 1'b1;
      end
      if (timer_period_start_o) begin
        since_start_q <= SinceWidth'(1);
        started_q     <= 1'b1;
      end else if (since_start_q != SinceWidth'(FramePeriod + 1)) begin
        since_start_q <= since_start_q + 1'b1;
      end
    end
  end

  // re-lock flush, one cycle after the request, and unlocked after it
  flush_follows_relock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timer_flush_o == relock_q);

  unlocked_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(flush_q && timer_locked_o));

  // the lock pulse marks the first locked cycle, and the cluster's first header
  // reached the timer LockDelay cycles before it
  lock_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timer_lock_o == (timer_locked_o && since_lock_q == '0) &&
      32'(since_lock_q) <= FramePeriod + 1);

  lock_on_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !timer_lock_o || header_q[LockDelay]);

  // the start flop is set a cycle ahead and must agree with the phase it anticipates
  start_at_phase_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timer_period_start_o == (timer_locked_o && phase_q == '0));

  // period starts only while locked, the first one period after the cluster's first
  // header and then exactly one period apart
  start_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !timer_period_start_o || timer_locked_o);

  first_start_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(timer_locked_o && !started_q) ||
      timer_period_start_o == (since_lock_q == SinceWidth'(FramePeriod - LockDelay)));

  start_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(timer_locked_o && started_q) ||
      timer_period_start_o == (since_start_q == SinceWidth'(FramePeriod)));


  // the period phase follows the lock and the starts, which makes the proof inductive
  phase_before_first_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(timer_locked_o && !started_q) ||
      (32'(since_lock_q) <= FramePeriod - LockDelay &&
       32'(phase_q) == (LockDelay + 32'(since_lock_q)) % FramePeriod));

  phase_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(timer_locked_o && started_q) ||
      (since_start_q != '0 && 32'(since_start_q) <= FramePeriod &&
       32'(phase_q) == 32'(since_start_q) % FramePeriod));

endmodule
// verilator lint_on SYNCASYNCNET

bind bht_event_timer bht_event_timer_chk #(
    .Links(Links),
    .Stubs(Stubs),
    .Skew (Skew)
) u_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .rx_timer_header_i   (rx_timer_header_i),
    .reg_timer_enable_i  (reg_timer_enable_i),
    .reg_timer_relock_i  (reg_timer_relock_i),
    .timer_period_start_o(timer_period_start_o),
    .timer_flush_o       (timer_flush_o),
    .timer_locked_o      (timer_locked_o),
    .timer_lock_o        (timer_lock_o),
    .phase_q             (phase_q)
);
