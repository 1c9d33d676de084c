module bht_event_timer
  import bht_pkg::*;
#(
    parameter int unsigned Links = NumLinks,
    parameter int unsigned Stubs = StubsPerFrame,
    parameter int unsigned Skew  = SkewBudget
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Links-1:0] rx_timer_header_i,
    input logic [Links-1:0] reg_timer_enable_i,
    input logic             reg_timer_relock_i,

    output logic                       timer_period_start_o,
    output logic                       timer_window_o,
    output logic                       timer_read_o,
    output logic [$clog2(Stubs+2)-1:0] timer_read_index_o,
    output logic                       timer_flush_o,
    output logic                       timer_locked_o,
    output logic                       timer_lock_o,
    output logic                       timer_upset_o
);

  localparam int unsigned FramePeriod = 2 * (Stubs + 2);
  localparam int unsigned PhaseWidth = $clog2(FramePeriod);
  localparam int unsigned IndexWidth = $clog2(Stubs + 2);
  localparam int unsigned WinWidth = $clog2(Links + 1);
  localparam int unsigned ReadyWidth = $clog2(Skew + 1);
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(FramePeriod - 1);
  localparam logic [PhaseWidth-1:0] SkewPhase = PhaseWidth'(Skew);
  localparam logic [PhaseWidth-1:0] LockPhase = PhaseWidth'(2 * Skew + 1);

  typedef struct packed {
    logic [Links-1:0] header;
    logic ready;
  } row_t;

  typedef struct packed {
    logic [WinWidth-1:0] count;
    logic header;
    logic ready;
  } window_t;

  logic                     flush_q;
  logic                     locked_q;
  logic                     locked_d;
  logic                     lock_q;
  logic    [PhaseWidth-1:0] phase_q;
  logic    [PhaseWidth-1:0] phase_d;
  logic    [PhaseWidth-1:0] phase_next;
  logic                     period_start_q;
  logic    [PhaseWidth-1:0] read_phase;
  logic                     read_live_q;
  logic                     read_live_d;
  logic    [ReadyWidth-1:0] ready_q;
  logic    [ReadyWidth-1:0] ready_d;

  row_t                     row_now;
  row_t    [      Skew-1:0] row_q;
  logic    [     Links-1:0] span;
  window_t                  window_now;
  window_t [    2*Skew-1:0] window_q;
  window_t                  candidate;
  logic    [    WinWidth:0] enabled;
  logic                     majority;
  logic                     beats_before;
  logic                     holds_after;
  logic                     lock_now;

  function automatic logic [WinWidth:0] count_ones(logic [Links-1:0] bits);
    logic [WinWidth:0] sum;
    sum = '0;
    for (int i = 0; i < Links; i++) sum += (WinWidth + 1)'(bits[i]);
    return sum;
  endfunction

  // lock and phase state, in three copies
  typedef enum int unsigned {
    UpsetFlush,
    UpsetReady,
    UpsetLocked,
    UpsetLock,
    UpsetPhase,
    UpsetReadLive,
    UpsetPeriodStart,
    NumUpsets
  } upset_e;

  logic [NumUpsets-1:0] upset;

  bht_tmr_reg u_tmr_flush (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (reg_timer_relock_i),
      .q_o    (flush_q),
      .upset_o(upset[UpsetFlush])
  );

  // cycles since the timer was released
  always_comb begin
    ready_d = ready_q;
    if (flush_q) begin
      ready_d = '0;
    end else if (ready_q != ReadyWidth'(Skew)) begin
      ready_d = ready_q + 1'b1;
    end
  end

  bht_tmr_reg #(
      .Width(ReadyWidth)
  ) u_tmr_ready (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (ready_d),
      .q_o    (ready_q),
      .upset_o(upset[UpsetReady])
  );

  assign row_now.header = rx_timer_header_i & reg_timer_enable_i & {Links{~locked_q}};
  assign row_now.ready  = (ready_q == ReadyWidth'(Skew));

  // window of the cycle Skew back, closed by the headers of this cycle
  always_comb begin
    span = row_now.header;
    for (int i = 0; i < Skew; i++) span |= row_q[i].header;
  end

  assign window_now.count  = WinWidth'(count_ones(span));
  assign window_now.header = |row_q[Skew-1].header;
  assign window_now.ready  = row_q[Skew-1].ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
      window_q <= '0;
    end else if (flush_q) begin
      row_q <= '0;
      window_q <= '0;
    end else begin
      row_q <= {row_q[Skew-2:0], row_now};
      window_q <= {window_q[2*Skew-2:0], window_now};
    end
  end

  // lock rule on the window that started 2 Skew cycles ago
  assign candidate = window_q[Skew-1];
  assign enabled   = count_ones(reg_timer_enable_i);
  assign majority  = {candidate.count, 1'b0} > enabled;

  always_comb begin
    beats_before = 1'b1;
    for (int j = Skew; j < 2 * Skew; j++) begin
      if (window_q[j].header && window_q[j].count >= candidate.count) beats_before = 1'b0;
    end
    holds_after = !(window_now.header && window_now.count > candidate.count);
    for (int j = 0; j < Skew - 1; j++) begin
      if (window_q[j].header && window_q[j].count > candidate.count) holds_after = 1'b0;
    end
  end

  assign lock_now = !locked_q && candidate.header && candidate.ready && majority &&
      beats_before && holds_after;

  // period phase, 0 at the period start
  assign phase_next = (phase_q == LastPhase) ? '0 : phase_q + 1'b1;

  always_comb begin
    locked_d = locked_q;
    phase_d = phase_q;
    read_live_d = read_live_q;
    if (flush_q) begin
      locked_d = 1'b0;
      read_live_d = 1'b0;
    end else if (lock_now) begin
      locked_d = 1'b1;
      phase_d = LockPhase;
      read_live_d = 1'b0;
    end else begin
      if (locked_q) begin
        phase_d = phase_next;
      end
      // a period has started by then, so the next header read is live
      if (locked_q && phase_q == SkewPhase - 1'b1) begin
        read_live_d = 1'b1;
      end
    end
  end

  bht_tmr_reg u_tmr_locked (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (locked_d),
      .q_o    (locked_q),
      .upset_o(upset[UpsetLocked])
  );

  bht_tmr_reg u_tmr_lock (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (lock_now & ~flush_q),
      .q_o    (lock_q),
      .upset_o(upset[UpsetLock])
  );

  bht_tmr_reg #(
      .Width(PhaseWidth)
  ) u_tmr_phase (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (phase_d),
      .q_o    (phase_q),
      .upset_o(upset[UpsetPhase])
  );

  bht_tmr_reg u_tmr_read_live (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (read_live_d),
      .q_o    (read_live_q),
      .upset_o(upset[UpsetReadLive])
  );

  // period start flop, set from the phase that the counter takes next
  bht_tmr_reg u_tmr_period_start (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (locked_q && !flush_q && phase_next == '0),
      .q_o    (period_start_q),
      .upset_o(upset[UpsetPeriodStart])
  );

  assign read_phase = (phase_q >= SkewPhase) ? phase_q - SkewPhase :
      PhaseWidth'(phase_q + PhaseWidth'(FramePeriod) - SkewPhase);

  assign timer_period_start_o = period_start_q;
  assign timer_window_o = locked_q && phase_q <= SkewPhase;
  assign timer_read_o = locked_q && read_live_q && !read_phase[0];
  assign timer_read_index_o = IndexWidth'(read_phase >> 1);
  assign timer_flush_o = flush_q;
  assign timer_locked_o = locked_q;
  assign timer_lock_o = lock_q;
  assign timer_upset_o = |upset;

endmodule
