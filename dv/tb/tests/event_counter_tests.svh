// cycle arithmetic mixes int and longint on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// counters that take one increment per event or lock, run to saturation at the reduced size
// The lock counter is saturated first, in a phase without events, because a re-lock drops the
// events in flight and the specification leaves open which of their increments were taken.
// Each lock is followed by a re-lock before its first period start. The event phase then sends
// 65,540 busy events, each with one link of every error status, an event ID jump and a peak
// overflow. Between rounds every link is masked, so that the counters stand still when read.
class bht_event_counter_saturation_test extends bht_status_test;
  localparam int Saturated = 65535;
  localparam int MissingLink = 3;
  localparam int MisalignedLink = 7;
  localparam int TimeoutLink = 9;
  localparam int FramingLink = 11;
  localparam int CrcLink = 12;
  localparam int AheadEvents = 64;

  bht_config busy;
  bht_config quiet;
  bht_event pattern;
  bht_fault faults[$];
  int fault_kind[NumLinks];
  bit [7:0] overflow_sectors;

  longint first;
  bit events_started;
  longint cleared_at = -1;
  int busy_count;
  int lock_count;
  bit sampled;
  longint sent_t0[$];
  bit [15:0] sent_id[$];

  function new(bht_env env);
    super.new(env, "event_counter_saturation");
  endfunction

  // fault of each faulty link and the counter it raises (k of the link counter address)
  function void make_faults();
    bht_fault missing = new(FaultMissing, MissingLink);
    bht_fault misaligned = new(FaultMisaligned, MisalignedLink, 0, 5);
    bht_fault timeout = new(FaultTimeout, TimeoutLink, 1, Skew + 2);
    bht_fault framing = new(FaultFramingTrailer, FramingLink);
    bht_fault crc = new(FaultCrc, CrcLink, 0, 3);
    faults = '{missing, misaligned, timeout, framing, crc};
    foreach (fault_kind[l]) fault_kind[l] = -1;
    fault_kind[MissingLink] = 0;
    fault_kind[MisalignedLink] = 1;
    fault_kind[TimeoutLink] = 2;
    fault_kind[FramingLink] = 3;
    fault_kind[CrcLink] = 4;
  endfunction

  // a few stubs on the good links that overflow the candidate list of at least one sector
  function void find_pattern();
    bht_model_trial trial = new(env.detector, busy, env.model.engine);
    for (int attempt = 0; attempt < 400; attempt++) begin
      bht_event ev = new();
      bht_model_event result;
      int sector = attempt % NumSectors;
      int wanted = NumCands + 2 + attempt / NumSectors % 5;
      int placed = 0;
      for (int tries = 0; tries < 100 && placed < wanted; tries++) begin
        bht_stub stub = env.gen.stub_for_bin(sector, urange(0, NumRows - 1), urange(0, NumCols - 1),
                                             urange(0, NumLayers - 1), busy);
        if (stub == null || fault_kind[stub.link] >= 0) continue;
        if (ev.link_stubs[stub.link].size() >= StubsPerFrame) continue;
        ev.link_stubs[stub.link].push_back(stub);
        placed++;
      end
      ev.finalize(1);
      result = trial.run(ev);
      if (result.overflow_flag == 0 || result.truncated_flag != 0) continue;
      pattern = ev;
      overflow_sectors = result.overflow_flag;
      $display("event_counter_saturation: %0d stubs overflow sectors %08b, found at attempt %0d",
               ev.stub_count(), overflow_sectors, attempt);
      return;
    end
    $fatal(1, "event_counter_saturation: no stub pattern found that overflows a sector");
  endfunction

  function longint period_start(int index);
    return first + PeriodCycles * longint'(index);
  endfunction

  // events surely counted and events possibly counted by a read that completes at cycle c
  function void event_bounds(longint c, output int low, output int high);
    longint complete;
    longint started;
    if (!events_started) begin
      low  = 0;
      high = 0;
      return;
    end
    complete = c - env.latency - 1 < first ? 0 :
        (c - env.latency - 1 - first) / PeriodCycles + 1;
    started = c < first ? 0 : (c - first) / PeriodCycles + 1;
    if (cleared_at >= first) begin
      complete -= (cleared_at - first) / PeriodCycles + 1;
      if (cleared_at - env.latency - 1 >= first)
        started -= (cleared_at - env.latency - 1 - first) / PeriodCycles + 1;
    end
    if (complete < 0) complete = 0;
    low  = complete > Saturated ? Saturated : int'(complete);
    high = started > Saturated ? Saturated : int'(started);
  endfunction

  task read_item(bit [15:0] addr, output bht_apb_item item);
    item = item_of(0, addr);
    env.apb_do(item);
  endtask

  // a read that the model predicts exactly, against the count the test expects, -1 for none
  task read_counter(bit [15:0] addr, int expected, string what);
    bht_apb_item item;
    read_item(addr, item);
    if (!item.exact) env.fail($sformatf("%s: %h read while the model cannot predict it", what, addr));
    else if (expected >= 0 && item.rdata != 32'(expected))
      env.fail($sformatf("%s: %h reads %0d, expected %0d", what, addr, item.rdata, expected));
  endtask

  task read_event_counter(string what);
    bht_apb_item item;
    int low, high;
    read_item(16'h084C, item);
    event_bounds(item.done_cycle, low, high);
    if (item.rdata < low || item.rdata > high)
      env.fail($sformatf("%s: event counter reads %0d at cycle %0d, expected %0d to %0d", what,
                         item.rdata, item.done_cycle, low, high));
  endtask

  // every counter of the register map
  task check_counters(string what);
    int busy_expected = busy_count > Saturated ? Saturated : busy_count;
    int lock_expected = lock_count > Saturated ? Saturated : lock_count;
    for (int l = 0; l < NumLinks; l++)
      for (int k = 0; k < 5; k++)
        read_counter(link_counter(l, k), fault_kind[l] == k ? busy_expected : 0,
                     $sformatf("%s, link %0d counter %0d", what, l, k));
    for (int s = 0; s < NumSectors; s++) begin
      read_counter(16'(16'h0800 + 4 * s), 0, $sformatf("%s, sector %0d truncations", what, s));
      read_counter(16'(16'h0820 + 4 * s), overflow_sectors[s] ? busy_expected : 0,
                   $sformatf("%s, sector %0d overflows", what, s));
    end
    read_counter(16'h0840, 0, $sformatf("%s, bend-filter drops", what));
    read_counter(16'h0844, -1, $sformatf("%s, fit rejects", what));
    read_counter(16'h0848, -1, $sformatf("%s, ownership drops", what));
    read_counter(16'h0850, busy_expected, $sformatf("%s, resynchronizations", what));
    read_counter(16'h0854, lock_expected, $sformatf("%s, locks", what));
    read_counter(16'h0858, -1, $sformatf("%s, duplicate removals", what));
    read_event_counter(what);
  endtask

  // lock phase: a header cluster on every link, then a re-lock before the first period start
  task locks(int count);
    longint cluster = env.next_start();
    longint relock;
    bit [31:0] data;
    for (int n = 0; n < count; n++) begin
      for (int l = 0; l < NumLinks; l++)
        env.phy.put(l, cluster, 1'b1, env.phy.header_word(l, 16'(n)));
      relock = cluster + 2 * Skew + 2;
      data = 32'h2;
      register_at(1, 16'h0008, relock, data);
      lock_count++;
      cluster = relock + 3 + Skew + 2;
    end
    env.wait_until(relock + 3 + 3 * PeriodCycles);
  endtask

  // busy events keep the link counter of every faulty link and the resynchronization counter
  // busy, and their IDs jump, so that the majority ID never equals the previous one plus one
  function void send_busy(int index);
    pattern.id = 16'(3 * index);
    env.send_faults(period_start(index), pattern, faults);
    sent_t0.push_back(period_start(index));
    sent_id.push_back(pattern.id);
  endfunction

  // latency bookkeeping of events that have left, so that a later event with the same ID is
  // never timed against an old period start
  function void forget_old();
    while (sent_t0.size() > 0 && sent_t0[0] + env.latency + 2 * PeriodCycles < env.cycle) begin
      bit [15:0] id = sent_id.pop_front();
      longint t0 = sent_t0.pop_front();
      if (env.t0_of_id.exists(int'(id)) && env.t0_of_id[int'(id)] == t0)
        env.t0_of_id.delete(int'(id));
    end
    env.monitor.events.delete();
    env.monitor_seen = 0;
  endfunction

  // reads every other cycle while the event counter passes 65,534
  task sample_event_counter();
    longint window_end = period_start(Saturated - 1) + env.latency + 2 * PeriodCycles;
    int previous = 0;
    int reads = 0;
    int at_last = 0;
    env.wait_until(period_start(Saturated - 3));
    while (env.cycle < window_end) begin
      bht_apb_item item;
      int low, high;
      read_item(16'h084C, item);
      event_bounds(item.done_cycle, low, high);
      reads++;
      if (item.rdata < low || item.rdata > high)
        env.fail($sformatf("event counter reads %0d at cycle %0d, expected %0d to %0d",
                           item.rdata, item.done_cycle, low, high));
      if (item.rdata < previous)
        env.fail($sformatf("event counter fell from %0d to %0d at cycle %0d", previous,
                           item.rdata, item.done_cycle));
      if (item.rdata == Saturated - 1) at_last++;
      previous = item.rdata;
    end
    if (at_last == 0) env.fail("event counter never read 65534 on its way to saturation");
    if (previous != Saturated) env.fail($sformatf("event counter ends at %0d", previous));
    $display("event_counter_saturation: %0d event counter reads across saturation, %0d of them 65534, the last 65535",
             reads, at_last);
    sampled = 1'b1;
  endtask

  // busy events from lead periods on, every link masked again from the period after the last
  task busy_round(int count, string what, int lead = 3);
    int start = (env.cycle < first ? 0 : int'((env.cycle - first) / PeriodCycles)) + lead;
    longint last = period_start(start + count - 1);
    longint window_end = period_start(Saturated - 1) + env.latency + 2 * PeriodCycles;
    bit sample_here = !sampled && cleared_at < 0 && window_end + 4 * PeriodCycles < last;
    int next = 0;
    bit [31:0] data;

    // events ahead of the commit, then the staging link mask and a commit in the period before
    while (next < count && next < AheadEvents) send_busy(start + next++);
    data = 32'h3_FFFF;
    register_at(1, 16'h0100, period_start(start - 1) + 2, data);
    data = 32'h1;
    register_at(1, 16'h0008, period_start(start - 1) + 4, data);
    env.active = busy.copy();

    // the quiet mask waits in the staging set until the last event
    data = 32'h0;
    register_at(1, 16'h0100, period_start(start) + 2, data);
    forever begin
      longint horizon = env.cycle + PeriodCycles * AheadEvents;
      while (next < count && period_start(start + next) <= horizon) send_busy(start + next++);
      forget_old();
      if (next == count && !sample_here) break;
      if (sample_here && period_start(Saturated - 3) <= env.cycle + PeriodCycles * AheadEvents / 2)
      begin
        sample_event_counter();
        sample_here = 1'b0;
      end else env.wait_cycles(PeriodCycles * AheadEvents / 2);
    end
    data = 32'h1;
    register_at(1, 16'h0008, last + 4, data);
    env.active = quiet.copy();
    busy_count += count;

    // every increment of the round complete
    env.wait_until(last + env.latency + 2 * PeriodCycles);
    forget_old();
    check_counters(what);
  endtask

  task run();
    longint lock;
    longint phase_start;
    bit [31:0] data;
    if (!ReducedSize) begin
      $display("event_counter_saturation: skipped, runs at the reduced size only (make reduced), because its 2.3 million cycles would take about 25 minutes at the full size");
      $display("TEST SKIPPED");
      $finish;
    end
    env.watchdog_limit = 64'd3_000_000;
    busy = env.detector.cfg.copy();
    busy.peak_threshold = 1;
    quiet = busy.copy();
    quiet.link_enable = '0;
    make_faults();
    find_pattern();
    env.bring_up(busy);

    // 65,534 locks, one more, two more
    phase_start = env.cycle;
    locks(Saturated - 1);
    check_counters("after 65534 locks");
    locks(1);
    check_counters("after 65535 locks");
    locks(2);
    check_counters("after 65537 locks");
    $display("event_counter_saturation: 65537 locks in %0d cycles", env.cycle - phase_start);

    // a lock that stays, with every link masked from the first period start on
    phase_start = env.cycle;
    data = 32'h0;
    register_at(1, 16'h0100, env.cycle + 4, data);
    lock = env.lock_at(env.next_start());
    first = lock + PeriodCycles;
    events_started = 1'b1;
    data = 32'h1;
    register_at(1, 16'h0008, lock + 2 * Skew + 3, data);
    env.active = quiet.copy();
    lock_count++;

    busy_round(Saturated - 1, "after 65534 busy events", 40);
    if (!sampled) env.fail("the event counter was not read across its saturation");
    busy_round(1, "after 65535 busy events");
    busy_round(3, "after 65538 busy events");

    // a clear, then counting from zero
    data = 32'h4;
    register_at(1, 16'h0008, env.cycle + 4, data);
    cleared_at = env.cycle;
    busy_count = 0;
    lock_count = 0;
    env.wait_cycles(4);
    check_counters("after a clear");
    busy_round(2, "two busy events after a clear");
    $display("event_counter_saturation: 65540 busy events in %0d cycles", env.cycle - phase_start);
  endtask
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on DECLFILENAME
// verilator lint_on UNUSEDSIGNAL
