// test arithmetic mixes int and longint on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off DECLFILENAME
virtual class bht_directed_test extends bht_test;
  function new(bht_env env, string name);
    super.new(env, name);
  endfunction

  // mask every link, so that counters settle, then read them all
  task read_counters();
    bht_config quiet;
    bit [31:0] data;
    quiet = env.active.copy();
    quiet.link_enable = '0;
    env.commit(quiet);
    env.wait_cycles(env.latency + 4 * PeriodCycles);
    for (int l = 0; l < NumLinks; l++) begin
      for (int k = 0; k < NumErrorKinds; k++)
      env.read(16'(AddrLinkCountBase + 32 * l + 4 * k), data);
    end
    for (int s = 0; s < NumSectors; s++) begin
      env.read(16'(AddrTruncCountBase + 4 * s), data);
      env.read(16'(AddrOverflowCountBase + 4 * s), data);
    end
    for (int a = AddrBendDropCount; a <= AddrDupDropCount; a += 4) env.read(16'(a), data);
    env.read(AddrStatus, data);
    env.read(AddrBuild, data);
    for (int i = 0; i < NumStageWords; i++) env.read(16'(AddrActiveBase + 4 * i), data);
  endtask

  function bht_event busy_event();
    return env.gen.physics_event(urange(1, 8), urange(0, 2), urange(1, 4), urange(0, 60));
  endfunction
endclass

// every link fault kind, one or two links at a time
class bht_link_fault_test extends bht_directed_test;
  function new(bht_env env);
    super.new(env, "link_faults");
  endfunction

  task run();
    longint first;
    start(first);
    for (int i = 0; i < 60; i++) begin
      bht_fault faults[$];
      int count = i % 3;
      for (int n = 0; n < count; n++) begin
        bht_fault fault = new(
            fault_e'(urange(1, 8)), urange(0, NumLinks - 1), urange(1, 17), urange(0, 14)
        );
        faults.push_back(fault);
      end
      env.send_faults(first + PeriodCycles * i, busy_event(), faults);
    end
    env.drain();
    read_counters();
  endtask
endclass

// re-lock requests in mid-traffic and while unlocked
class bht_relock_test extends bht_directed_test;
  function new(bht_env env);
    super.new(env, "relock");
  endfunction

  task run();
    longint first;
    env.monitor.allow_cut = 1'b1;
    start(first);
    for (int i = 0; i < 50; i++) env.send(first + PeriodCycles * i, busy_event(), 0);
    env.wait_until(first + PeriodCycles * 9 + urange(0, PeriodCycles - 1));
    env.write(AddrCtrl, 32'h2);
    env.wait_until(first + PeriodCycles * 20 + urange(0, PeriodCycles - 1));
    env.write(AddrCtrl, 32'h3);
    env.wait_until(first + PeriodCycles * 21 + urange(0, PeriodCycles - 1));
    env.write(AddrCtrl, 32'h2);
    env.drain();
    read_counters();
    env.write(AddrCtrl, 32'h6);
    env.wait_cycles(4 * PeriodCycles);
    read_counters();
  endtask
endclass

// resets in mid-traffic with an access pending when each ends
class bht_reset_traffic_test extends bht_directed_test;
  function new(bht_env env);
    super.new(env, "reset_traffic");
  endfunction

  task run();
    longint first;
    longint from;
    bit [31:0] data;
    bht_apb_item item;
    env.monitor.allow_cut = 1'b1;
    start(first);
    for (int i = 0; i < 40; i++) env.send(first + PeriodCycles * i, busy_event(), 0);
    for (int n = 0; n < 2; n++) begin
      from = first + PeriodCycles * (8 + 12 * n) + urange(0, PeriodCycles - 1);
      env.wait_until(from - 2);
      env.schedule_reset(from, from + urange(1, 6));
      item = new();
      item.write = 1'b0;
      item.addr = AddrStatus;
      env.apb.post(item);
      env.wait_until(from + 10);
      env.commit(env.detector.cfg);
    end
    env.drain();
    env.read(AddrId, data);
    read_counters();
  endtask
endclass

// staging writes, commits and table writes under traffic
class bht_config_traffic_test extends bht_directed_test;
  function new(bht_env env);
    super.new(env, "config_traffic");
  endfunction

  task run();
    longint first;
    bht_config next;
    start(first);
    for (int i = 0; i < 80; i++) env.send(first + PeriodCycles * i, busy_event());
    for (int n = 0; n < 25; n++) begin
      env.wait_until(first + PeriodCycles * (2 + 3 * n) + urange(0, PeriodCycles - 1));
      next = env.detector.cfg.copy();
      case (urange(
          0, 7
      ))
        0: next.k = env.detector.cfg.k + urange(-300, 300);
        1: next.bend_tol = urange(0, 80);
        2: next.peak_threshold = urange(3, 7);
        3: next.min_layers = urange(0, 6);
        4: next.link_enable[urange(0, NumLinks-1)] = 1'b0;
        5: next.phi_margin = urange(0, 1500);
        6: next.eta_margin = urange(0, 300);
        default: next.vertex_window = urange(0, 20);
      endcase
      if (urange(0, 3) == 0) begin
        int pair = urange(0, NumPairs - 1);
        int index = urange(0, 255);
        word_t entry = env.detector.table_entry(pair, index);
        if (urange(0, 1) == 0) entry[5:0] = 6'($urandom);
        env.write_entry(pair, index, entry);
      end
      env.write_staging(next);
      if (urange(0, 1) == 0) env.wait_cycles(urange(0, PeriodCycles));
      env.write(AddrCtrl, 32'h1);
      env.active = next.copy();
    end
    env.drain();
    read_counters();
  endtask
endclass

// counter saturation by the bend filter, then a clear
class bht_saturation_test extends bht_directed_test;
  function new(bht_env env);
    super.new(env, "saturation");
  endfunction

  task run();
    longint first;
    bht_config narrow;
    int events = 260;
    narrow = env.detector.cfg.copy();
    narrow.bend_tol = 0;
    env.watchdog_limit = 60000 + PeriodCycles * events;
    start(first, narrow);
    for (int i = 0; i < events; i++) env.send(first + PeriodCycles * i, env.gen.full_event(0));
    env.drain();
    read_counters();
    env.read_check(AddrBendDropCount, 32'd65535, "bend-filter drops saturated");
    env.write(AddrCtrl, 32'h4);
    env.wait_cycles(2 * PeriodCycles);
    env.read_check(AddrBendDropCount, 32'd0, "bend-filter drops cleared");
  endtask
endclass

// plateaus of the specification and equal qualities across sectors
class bht_plateau_test extends bht_directed_test;
  function new(bht_env env);
    super.new(env, "plateau");
  endfunction

  function bht_event shaped_event(int sector, int rows[], int cols[]);
    bht_event ev = env.gen.new_event();
    foreach (rows[i]) begin
      for (int layer = 0; layer < 5; layer++) begin
        bht_stub stub = env.gen.stub_for_bin(sector, rows[i], cols[i], layer, env.active);
        if (stub != null && ev.link_stubs[stub.link].size() < StubsPerFrame)
          ev.link_stubs[stub.link].push_back(stub);
      end
    end
    ev.finalize();
    return ev;
  endfunction

  task run();
    longint   first;
    bht_event events[$];
    start(first);
    for (int n = 0; n < 8; n++) begin
      events.push_back(shaped_event(n % NumSectors, '{10, 10, 9, 9}, '{4, 5, 6, 7}));
      events.push_back(shaped_event(n % NumSectors, '{10, 10, 11}, '{10, 12, 11}));
      events.push_back(shaped_event(n % NumSectors, '{20, 20, 21, 21}, '{20, 21, 20, 21}));
    end
    send_all(first, events);
    env.drain();
    expect_events(events);
  endtask
endclass

// hough bin counts past 7, with every stub of a track sent twice
// Each bin that a layer votes into then takes two votes of it, so a peak of m layers holds 2 m
// votes. A count that wrapped instead of saturating would read 2 m mod 8, which is never 7.
class bht_bin_count_test extends bht_directed_test;
  function new(bht_env env);
    super.new(env, "bin_count_saturation");
  endfunction

  // a track of the first layers of a sector in one bin, 0 when a stub cannot be placed
  function bit place(bht_event ev, int sector, int row, int col, int layers, int copies);
    bht_stub stubs[$];
    for (int layer = 0; layer < layers; layer++) begin
      bht_stub stub = env.gen.stub_for_bin(sector, row, col, layer, env.active);
      if (stub == null) return 0;
      stubs.push_back(stub);
    end
    foreach (stubs[i]) begin
      int used = copies;
      foreach (stubs[j]) if (j < i && stubs[j].link == stubs[i].link) used += copies;
      if (ev.link_stubs[stubs[i].link].size() + used > StubsPerFrame) return 0;
    end
    foreach (stubs[i]) repeat (copies) ev.link_stubs[stubs[i].link].push_back(stubs[i]);
    return 1;
  endfunction

  task run();
    // sector, layers and copies of each track
    int sectors[5] = '{0, 3, 5, 6, 1};
    int layers[5] = '{7, 5, 4, 6, 7};
    int copies[5] = '{2, 2, 2, 1, 1};
    longint first;
    bht_event events[$];
    bht_config c = env.detector.cfg.copy();
    int checked = 0;
    // a doubled layer has no single stub, so the first estimate is 0 and the cut is opened
    c.peak_threshold = 4;
    c.min_layers = 4;
    c.residual_cut = 4095;
    start(first, c);

    for (int n = 0; n < 8; n++) begin
      bht_event ev = env.gen.new_event();
      foreach (sectors[t]) begin
        int tries = 0;
        while (!place(ev, sectors[t], urange(6, 25), urange(12, 19), layers[t], copies[t])) begin
          tries++;
          if (tries == 50) $fatal(1, "bin_count_saturation: no bin found for sector %0d", sectors[t]);
        end
      end
      ev.finalize();
      events.push_back(ev);
    end
    send_all(first, events);
    env.drain();
    expect_events(events);

    // every track of a sector with doubled stubs shows 7, and each such sector has one
    foreach (events[e]) begin
      bht_out_event out = output_of(events[e].id);
      if (out == null) continue;
      foreach (sectors[t]) begin
        int found = 0;
        if (copies[t] == 1) continue;
        foreach (out.tracks[i]) begin
          if (out.tracks[i].sector != sectors[t]) continue;
          found++;
          if (out.tracks[i].count != 7)
            env.fail($sformatf(
                     "event %0d sector %0d: bin count %0d for a peak whose every layer voted twice, expected 7",
                     events[e].id, sectors[t], out.tracks[i].count));
        end
        if (found == 0)
          env.fail($sformatf("event %0d: no track in sector %0d, where %0d layers voted twice",
                             events[e].id, sectors[t], layers[t]));
        checked += found;
      end
    end
    $display("bin_count_saturation: %0d tracks with 8 to 14 votes in their peak bin read count 7",
             checked);
  endtask
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on DECLFILENAME
