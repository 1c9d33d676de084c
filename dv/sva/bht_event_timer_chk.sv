module bht_event_timer_chk
  import bht_pkg::*;
#(
    parameter int unsigned Stubs = StubsPerFrame
) (
    input logic clk_i,
    input logic rst_ni,
    input logic reg_timer_relock_i,
    input logic timer_period_start_o,
    input logic timer_flush_o,
    input logic timer_locked_o,
    input logic timer_lock_o
);

  localparam int unsigned FramePeriod = 2 * (Stubs + 2);

  // re-lock flush, one cycle after the request
  assert_flush_follows_relock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_timer_relock_i |=> timer_flush_o);

  assert_flush_only_on_relock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timer_flush_o |-> $past(
      reg_timer_relock_i
  ));

  assert_unlocked_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timer_flush_o |=> !timer_locked_o);

  // period starts only while locked, a whole period apart
  assert_start_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timer_period_start_o |-> timer_locked_o);

  assert_start_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timer_period_start_o |-> ($past(
      timer_period_start_o, FramePeriod
  ) || !$past(
      timer_locked_o, FramePeriod
  )));

  assert_lock_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timer_lock_o |-> timer_locked_o && !$past(
      timer_locked_o
  ));

endmodule

bind bht_event_timer bht_event_timer_chk #(
    .Stubs(Stubs)
) u_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .reg_timer_relock_i  (reg_timer_relock_i),
    .timer_period_start_o(timer_period_start_o),
    .timer_flush_o       (timer_flush_o),
    .timer_locked_o      (timer_locked_o),
    .timer_lock_o        (timer_lock_o)
);
