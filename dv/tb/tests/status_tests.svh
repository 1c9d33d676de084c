// cycle arithmetic mixes int and longint on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off DECLFILENAME
// counters, link status and link words around resets, on exact cycles
class bht_status_test extends bht_interface_test;
  // descriptor and counter increments of an event
  localparam int CountCycle = Skew + 40;

  function new(bht_env env, string name);
    super.new(env, name);
  endfunction

  static function bit [15:0] link_counter(int link, int kind);
    return 16'(16'h0400 + 32 * link + 4 * kind);
  endfunction

  task read_at(bit [15:0] addr, longint done, bit [31:0] expected, string what);
    bit [31:0] data;
    register_at(0, addr, done, data);
    if (data != expected)
      env.fail($sformatf("%s: %h read at cycle %0d returned %0d, expected %0d", what, addr, done,
                         data, expected));
  endtask

  task clear_at(longint done);
    bit [31:0] data = 32'h4;
    register_at(1, 16'h0008, done, data);
  endtask

  task check_output(longint t0, bit [15:0] id, bit resync, bit [17:0] link_error, string what);
    bht_out_event out = output_at(t0);
    if (out == null) env.fail($sformatf("%s: no output for the period start at %0d", what, t0));
    else if (out.id != id || out.resync != resync || out.link_error != link_error)
      env.fail($sformatf(
               "%s: event ID %0d, resync %0d, link errors %05h; expected ID %0d, resync %0d, link errors %05h",
               what, out.id, out.resync, out.link_error, id, resync, link_error));
  endtask

  // a frame whose words from late on arrive delay cycles after their slot
  function void put_frame(int link, longint t0, bht_event ev, bit [15:0] id, int field,
                          bit bad_crc, int late, int delay);
    word_t words[FrameWords];
    bit [31:0] crc = 32'hFFFF_FFFF;
    longint start = t0 + env.phy.skew[link];
    words[0] = env.phy.header_word(field, id);
    for (int k = 1; k <= StubsPerFrame; k++) words[k] = ev.slot_word(link, k - 1);
    for (int k = 0; k <= StubsPerFrame; k++) crc = tb_crc_word(crc, words[k]);
    words[FrameWords-1] = env.phy.trailer_word(bad_crc ? ~crc : crc);
    env.phy.cut(link, start);
    for (int k = 0; k < FrameWords; k++)
      env.phy.put(link, start + 2 * k + (late > 0 && k >= late ? delay : 0),
                  k == 0 || k == FrameWords - 1, words[k]);
  endfunction
endclass

// counter clears one cycle before, in and one cycle after the increment cycle
class bht_counter_clear_test extends bht_status_test;
  function new(bht_env env);
    super.new(env, "counter_clear_edges");
  endfunction

  task run();
    longint first;
    longint t[int];
    bit [15:0] ids[int];
    bit [15:0] base;
    bit [15:0] counted[4];
    string names[4];
    int offsets[3] = '{-1, 0, 1};
    int count, resync_count, after;
    int jumps = 0;
    counted[0] = 16'h084C;
    counted[1] = link_counter(5, 0);
    counted[2] = link_counter(13, 4);
    counted[3] = 16'h0850;
    names[0] = "events";
    names[1] = "link 5 missing";
    names[2] = "link 13 CRC errors";
    names[3] = "resynchronizations";
    start(first);

    // link 5 missing and link 13 with a CRC error in every event, an ID jump at each clear
    base = env.gen.next_id;
    for (int i = 0; i < 14; i++) begin
      bht_fault faults[$];
      bht_fault missing = new(FaultMissing, 5);
      bht_fault crc = new(FaultCrc, 13, 17, 3);
      bht_event ev = env.gen.physics_event(3, 0, 0, 20);
      if (i == 4 || i == 7 || i == 10) jumps++;
      ev.id = base + 16'(i + 100 * jumps);
      ids[i] = ev.id;
      t[i] = first + PeriodCycles * i;
      faults.push_back(missing);
      faults.push_back(crc);
      env.send_faults(t[i], ev, faults);
    end
    env.gen.next_id = base + 16'(14 + 100 * jumps);

    clear_at(t[0] + 20);

    // the increment cycle from reads on either side
    read_at(counted[0], t[2] + CountCycle - 2, 2, "events two cycles before the increment");
    read_at(counted[1], t[2] + CountCycle, 2, "link 5 missing in the increment cycle");
    read_at(counted[2], t[2] + CountCycle + 2, 3, "link 13 CRC errors two cycles after it");
    read_at(counted[0], t[3] + CountCycle - 1, 3, "events one cycle before the increment");
    read_at(counted[1], t[3] + CountCycle + 1, 4, "link 5 missing one cycle after it");

    // clears at T0 + D + 39, 40 and 41
    count = 4;
    resync_count = 0;
    foreach (offsets[n]) begin
      longint t0 = t[4+3*n];
      for (int c = 0; c < 4; c++)
        read_at(counted[c], t0 + CountCycle - 10 + 2 * c, c == 3 ? resync_count : count, $sformatf(
                "%s before a clear at offset %0d", names[c], offsets[n]));
      clear_at(t0 + CountCycle + offsets[n]);
      after = offsets[n] < 0 ? 1 : 0;
      for (int c = 0; c < 4; c++)
        read_at(counted[c], t0 + CountCycle + 3 + 2 * c, after, $sformatf(
                "%s after a clear at offset %0d from the increment", names[c], offsets[n]));
      count = after + 2;
      resync_count = after;
    end
    for (int c = 0; c < 4; c++)
      read_at(counted[c], t[13] + CountCycle - 10 + 2 * c, c == 3 ? 0 : count, $sformatf(
              "%s after the last clear", names[c]));
    env.drain();

    foreach (ids[i])
      check_output(t[i], ids[i], i == 4 || i == 7 || i == 10, 18'h02020, $sformatf(
                   "event index %0d", i));
    $display("counter_clear_edges: clears at T0 + D + 39, 40 and 41 against the event and link error increments");
  endtask
endclass

// truncation counter of sector 0 up to saturation
// Every stub lands in sector 0 alone, so each full event truncates 288 - 72 copies there.
class bht_truncation_saturation_test extends bht_status_test;
  localparam int PerEvent = 18 * 16 - 72;

  function new(bht_env env);
    super.new(env, "truncation_saturation");
  endfunction

  function bht_event sector_zero_event(bht_config c);
    bht_event ev = env.gen.new_event();
    bht_copy list[$];
    for (int l = 0; l < NumLinks; l++) begin
      while (ev.link_stubs[l].size() < StubsPerFrame) begin
        bht_stub stub = env.detector.noise_stub(l);
        env.detector.copies(stub, c, list);
        if (list.size() == 1 && list[0].sector == 0) ev.link_stubs[l].push_back(stub);
      end
    end
    ev.finalize();
    return ev;
  endfunction

  task run();
    bht_config c = env.detector.cfg.copy();
    longint first;
    bit full[int];
    int unsaturated = 65535 / PerEvent;
    int last;
    c.phi_boundary = 16383;
    c.phi_margin = 0;
    for (int e = 1; e <= 3; e++) c.eta_boundary[e] = 2047;
    c.eta_margin = 0;
    start(first, c);

    // full events, a gap, the one that saturates, a gap and two more
    for (int i = 0; i < unsaturated; i++) full[i] = 1;
    full[unsaturated+9] = 1;
    full[unsaturated+19] = 1;
    full[unsaturated+20] = 1;
    last = unsaturated + 30;
    for (int i = 0; i < last; i++)
      env.send(first + PeriodCycles * i, full.exists(i) ? sector_zero_event(c) : env.gen.empty_event());

    env.wait_until(first + PeriodCycles * (unsaturated - 1) + env.latency + 10);
    read_at(16'h0800, env.cycle + 3, unsaturated * PerEvent, "sector 0 truncations before saturation");
    env.wait_until(first + PeriodCycles * (unsaturated + 9) + env.latency + 10);
    read_at(16'h0800, env.cycle + 3, 65535, "sector 0 truncations after the saturating event");
    env.drain();
    env.read_check(16'h0800, 65535, "sector 0 truncations after two more full events");
    for (int s = 1; s < NumSectors; s++)
      env.read_check(16'(16'h0800 + 4 * s), 0, $sformatf("sector %0d truncations", s));
    env.read_check(16'h0840, 0, "bend-filter drops");

    for (int i = 0; i < last; i++) begin
      bht_out_event out = output_at(first + PeriodCycles * i);
      if (out == null) env.fail($sformatf("no output for event index %0d", i));
      else if (out.truncated != (full.exists(i) ? 8'h01 : 8'h00))
        env.fail($sformatf("event index %0d: truncation flags %02h", i, out.truncated));
    end
    $display("truncation_saturation: %0d events of %0d truncated copies, then saturation at 65535",
             unsaturated + 3, PerEvent);
  endtask
endclass

// a valid word in the last reset cycle does not hide a word in the first cycle out of reset
// The word after reset can only show in the lock windows. Headers on the links under test in
// the first cycle out of reset tie the window of the majority cluster D cycles later, so that
// cluster must not become the lock point. Any one of those headers ignored breaks the tie.
class bht_reset_words_test extends bht_status_test;
  typedef enum int {
    WordHeader,
    WordHeld,
    WordStub,
    WordTrailer
  } reset_word_e;

  longint locks[$];

  function new(bht_env env);
    super.new(env, "reset_words");
  endfunction

  task trial(longint from, int tested[2], reset_word_e words[2], int late[2], string what);
    longint rise = from + 3;
    longint out_of_reset = rise + 2;
    longint tie = out_of_reset + Skew;
    longint lock = tie + PeriodCycles;
    bit [15:0] id = 16'($urandom);
    bit busy[NumLinks];
    int majority = 0;
    bit [31:0] data;

    // reset, the links quiet from its first cycle
    env.schedule_reset(from, rise);
    for (int l = 0; l < NumLinks; l++) begin
      env.phy.cut(l, from);
      busy[l] = 1'b0;
    end

    // links under test, a word in the last reset cycle and a header after it
    foreach (tested[i]) begin
      int l = tested[i];
      busy[l] = 1'b1;
      case (words[i])
        WordHeader: env.phy.put(l, out_of_reset - 1, 1'b1, env.phy.header_word(l, id));
        WordHeld:
        for (longint c = from - 1; c < out_of_reset; c++)
          env.phy.put(l, c, 1'($urandom), {$urandom, $urandom});
        WordStub: env.phy.put(l, out_of_reset - 1, 1'b0, {1'b1, 63'({$urandom, $urandom})});
        default: env.phy.put(l, out_of_reset - 1, 1'b1, env.phy.trailer_word($urandom));
      endcase
      env.phy.put(l, out_of_reset, 1'b1, env.phy.header_word(l, id));
    end

    // ten links D cycles later, and as many late links as tested ones one cycle after that
    foreach (late[i]) begin
      busy[late[i]] = 1'b1;
      env.phy.put(late[i], tie + 1, 1'b1, env.phy.header_word(late[i], id));
    end
    for (int l = 0; l < NumLinks && majority < 10; l++) begin
      if (busy[l]) continue;
      env.phy.put(l, tie, 1'b1, env.phy.header_word(l, id));
      majority++;
    end

    // the lock cluster a period later, then three events
    env.send(lock, env.gen.empty_event(), 0);
    for (int k = 1; k <= 3; k++)
      env.send(lock + PeriodCycles * k, env.gen.physics_event(3, 0, 0, 20));
    locks.push_back(lock);

    // a lock at the tied cluster would show from tie + 2D + 1
    env.wait_until(out_of_reset);
    for (int n = 0; n < 2; n++) begin
      register_at(0, 16'h000C, tie + 2 * Skew + 5 + 12 * n, data);
      if (data[0])
        env.fail($sformatf("%s: STATUS.LOCKED set at cycle %0d, after a lock to the cluster at %0d",
                           what, tie + 2 * Skew + 5 + 12 * n, tie));
    end
    register_at(0, 16'h000C, lock + 2 * Skew + 3, data);
    if (!data[0])
      env.fail($sformatf("%s: STATUS.LOCKED clear at cycle %0d, after the cluster at %0d", what,
                         lock + 2 * Skew + 3, lock));
    read_at(16'h0854, lock + 2 * Skew + 5, 1, $sformatf("%s, lock counter", what));

    // the detector's set again, pending from the reset values
    env.commit(env.detector.cfg);
  endtask

  task run();
    longint from;
    env.wait_until(10);
    env.bring_up();

    // unlocked, a header and a held valid in the last reset cycle
    trial(env.cycle + 20, '{0, 1}, '{WordHeader, WordHeld}, '{14, 15},
          "header and held valid");

    // locked with events in flight, a stub and a trailer there
    env.monitor.allow_cut = 1;
    from = locks[0] + PeriodCycles * 13 + 15;
    for (int i = 4; i < 14; i++)
      env.send(locks[0] + PeriodCycles * i, env.gen.physics_event(3, 0, 0, 20), 0);
    env.wait_until(from - 30);
    trial(from, '{2, 3}, '{WordStub, WordTrailer}, '{16, 17}, "stub and trailer under traffic");
    env.drain();

    foreach (locks[n]) begin
      if (output_at(locks[n]) != null)
        env.fail($sformatf("trial %0d: the event of the lock cluster at %0d left the block", n,
                           locks[n]));
      for (int k = 1; k <= 3; k++)
        if (output_at(locks[n] + PeriodCycles * k) == null)
          env.fail($sformatf("trial %0d: no output for the period start at %0d", n,
                             locks[n] + PeriodCycles * k));
    end
    $display("reset_words: words in the last reset cycle before headers in the first cycle out of reset, two trials");
  endtask
endclass

// status precedence on one link each: misaligned over timeout, timeout over a CRC error
// A late word comes D + 1 cycles after its slot, one cycle past its read time. For a timeout at
// slot 16 or 17 the link's next header must come after that read time, so links 10 and 12 run
// late by 8 and 6 cycles from the next event on. On link 15 the next header comes on time and
// takes slot 16, which is a framing fault, so link 15 misses the next event.
class bht_status_precedence_test extends bht_status_test;
  function new(bht_env env);
    super.new(env, "status_precedence");
  endfunction

  task run();
    longint first;
    longint t[int];
    bht_event events[$];
    int id_offset[NumLinks];
    int field[NumLinks];
    int late[NumLinks];
    bit bad_crc[NumLinks];
    int kind[NumLinks];
    bit [17:0] errors = '0;
    start(first);
    for (int i = 0; i < 5; i++) begin
      events.push_back(env.gen.physics_event(4, 0, 0, 20));
      t[i] = first + PeriodCycles * i;
    end
    for (int l = 0; l < NumLinks; l++) begin
      id_offset[l] = 0;
      field[l] = l;
      late[l] = 0;
      bad_crc[l] = 1'b0;
      kind[l] = -1;
    end

    // misaligned by event ID with a timeout at the first, second and ninth slot
    id_offset[2] = 7;
    late[2] = 1;
    id_offset[3] = 8;
    late[3] = 2;
    id_offset[4] = 9;
    late[4] = 9;

    // misaligned by link ID with a timeout at the first slot
    field[6] = 7;
    late[6] = 1;

    // CRC error with a timeout at slot 5, at the trailer and at the last stub slot
    late[8] = 5;
    bad_crc[8] = 1'b1;
    late[10] = 17;
    bad_crc[10] = 1'b1;
    late[12] = 16;
    bad_crc[12] = 1'b1;

    // CRC error with the last stub slot overtaken by the next header
    late[15] = 16;
    bad_crc[15] = 1'b1;

    // one of each alone
    bad_crc[14] = 1'b1;
    id_offset[16] = 10;

    foreach (kind[l]) begin
      if (id_offset[l] != 0 || field[l] != l) kind[l] = 1;
      else if (l == 15) kind[l] = 3;
      else if (late[l] > 0) kind[l] = 2;
      else if (bad_crc[l]) kind[l] = 4;
      if (kind[l] >= 0) errors[l] = 1'b1;
    end

    env.send(t[0], events[0]);
    env.send(t[1], events[1]);
    for (int l = 0; l < NumLinks; l++)
      put_frame(l, t[2], events[2], events[2].id + 16'(id_offset[l]), field[l], bad_crc[l],
                late[l], Skew + 1);
    env.t0_of_id[int'(events[2].id)] = t[2];
    env.phy.skew[10] = Skew;
    env.phy.skew[12] = Skew - 2;
    env.send(t[3], events[3]);
    env.send(t[4], events[4]);
    fillers(t[4] + PeriodCycles, 24);

    // counters while the fillers keep every link busy
    env.wait_until(t[4] + CountCycle + 2);
    for (int l = 0; l < NumLinks; l++)
      for (int k = 0; k < 5; k++)
        env.read_check(link_counter(l, k), k == kind[l] || (l == 15 && k == 0) ? 1 : 0,
                       $sformatf("link %0d error counter %0d", l, k));
    env.drain();

    for (int i = 0; i < 5; i++)
      check_output(t[i], events[i].id, 0, i == 2 ? errors : i == 3 ? 18'h08000 : '0, $sformatf(
                   "event index %0d", i));
    $display("status_precedence: misaligned with timeouts at slots 1, 2 and 9, CRC errors with timeouts at slots 5, 16 and 17 and with slot 16 overtaken");
  endtask
endclass

// fit rejects past 65535, beside a missing link and a CRC error counted in every event
// A per-link error counter takes one increment per event at most, so its saturation needs 65535
// events (2,359,260 cycles). The fit-reject counter takes up to 128 per event and is saturated
// instead, while the link counters count every event of the run exactly.
class bht_reject_saturation_test extends bht_status_test;
  localparam int MissingLink = 3;
  localparam int CrcLink = 12;
  bht_config busy;
  bht_config quiet;
  longint first;
  int counted;

  function new(bht_env env);
    super.new(env, "reject_saturation");
  endfunction

  function longint period_after(longint cycle);
    return first + PeriodCycles * ((cycle - first) / PeriodCycles + 1);
  endfunction

  task read_exact(bit [15:0] addr, output bit [31:0] data);
    bht_apb_item item = item_of(0, addr);
    env.apb_do(item);
    data = item.rdata;
    if (!item.exact) env.fail($sformatf("read of %h not predicted exactly by the model", addr));
  endtask

  // noise events from a period start on, every link masked from the period after the last
  // Both commits fall inside the period before they apply, so that no event runs with the links
  // enabled and nothing sent. A round has at least three events, which leaves time for the
  // staging writes of the quiet set.
  task round(int count);
    longint start;
    longint last;
    env.write_staging(busy);
    start = period_after(env.cycle + 2);
    env.wait_until(start + 2);
    env.write(AddrCtrl, 32'h1);
    env.active = busy.copy();
    start += PeriodCycles;

    env.gen.next_id += 16'd1000;
    for (int i = 0; i < count; i++) begin
      bht_fault faults[$];
      bht_fault missing = new(FaultMissing, MissingLink);
      bht_fault crc = new(FaultCrc, CrcLink, 17, 3);
      faults.push_back(missing);
      faults.push_back(crc);
      env.send_faults(start + PeriodCycles * i, env.gen.full_event(0), faults);
    end

    // the pending commit takes the staging set of its period start, so the quiet set waits
    env.wait_until(start + 2);
    env.write_staging(quiet);
    last = start + PeriodCycles * (count - 1);
    env.wait_until(last + 2);
    env.write(AddrCtrl, 32'h1);
    env.active = quiet.copy();
    counted += count;
    env.wait_until(last + env.latency + 3 * PeriodCycles);
  endtask

  // every counter against the model, the link counters and fit rejects also against the test
  task check_counters(string what, bit saturated, output int rejects);
    bit [31:0] data;
    for (int l = 0; l < NumLinks; l++) begin
      for (int k = 0; k < 5; k++) begin
        int expected = (l == MissingLink && k == 0) || (l == CrcLink && k == 4) ? counted : 0;
        read_exact(link_counter(l, k), data);
        if (data != expected)
          env.fail($sformatf("%s: link %0d counter %0d reads %0d, expected %0d", what, l, k, data,
                             expected));
      end
    end
    for (int s = 0; s < NumSectors; s++) begin
      read_exact(16'(16'h0800 + 4 * s), data);
      read_exact(16'(16'h0820 + 4 * s), data);
    end
    for (int a = 16'h0840; a <= 16'h0858; a += 4) begin
      if (a == 16'h084C) env.read(16'(a), data);
      else read_exact(16'(a), data);
      if (a == 16'h0844) rejects = int'(data);
    end
    if (saturated ? rejects != 65535 : rejects == 0 || rejects == 65535)
      env.fail($sformatf("%s: fit rejects read %0d, expected %s", what, rejects,
                         saturated ? "65535" : "a count between 1 and 65534"));
  endtask

  task run();
    int rejects;
    bit [31:0] data;
    longint lock;
    busy = env.detector.cfg.copy();
    busy.peak_threshold = 1;
    busy.min_layers = 7;
    busy.phi_margin = 0;
    busy.eta_margin = 0;
    quiet = busy.copy();
    quiet.link_enable = '0;

    // links masked from the first period start on
    env.bring_up(busy);
    lock = env.lock_at(env.next_start());
    first = lock + PeriodCycles;
    env.write_staging(quiet);
    env.wait_until(lock + 2 * Skew + 4);
    env.write(AddrCtrl, 32'h1);
    env.active = quiet.copy();
    env.wait_until(first + 2);

    // every candidate is a fit reject, up to 16 per sector and event
    round(300);
    check_counters("after 300 events", 0, rejects);
    $display("reject_saturation: %0d fit rejects after 300 events, %0.1f per event", rejects,
             real'(rejects) / 300.0);
    round(400);
    check_counters("after 700 events", 1, rejects);
    round(20);
    check_counters("after 720 events", 1, rejects);

    // a clear, then three events count from zero
    env.write(AddrCtrl, 32'h4);
    counted = 0;
    env.wait_cycles(4);
    read_exact(16'h0844, data);
    if (data != 0) env.fail($sformatf("fit rejects read %0d after a clear", data));
    round(3);
    check_counters("three events after a clear", 0, rejects);
    $display("reject_saturation: fit rejects at 65535 after 700 and 720 events, %0d after a clear and three events, link %0d missing and link %0d CRC error counted in each",
             rejects, MissingLink, CrcLink);
  endtask
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on DECLFILENAME
