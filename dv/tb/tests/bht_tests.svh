// generator self-check: layers that reach one bin of the home sector
class bht_geometry_test extends bht_test;
  function new(bht_env env);
    super.new(env, "geometry");
  endfunction

  task run();
    int good = 0, total = 0, copies = 0, stubs = 0;
    bht_config c = env.detector.cfg;
    for (int n = 0; n < 2000; n++) begin
      bht_event ev = env.gen.new_event();
      bht_track_truth track = env.gen.draw_track(env.detector.vertex_sigma * gauss(), 0);
      int masks[int];
      int best = 0;
      env.gen.add_track(ev, track);
      ev.finalize();
      if (track.layer_count() < 5) continue;
      total++;
      foreach (ev.slots[l, k]) begin
        bht_copy list[$];
        if (ev.slots[l][k] == null) continue;
        env.detector.copies(ev.slots[l][k], c, list);
        stubs++;
        copies += list.size();
        foreach (list[i]) begin
          for (int col = list[i].col_lo; col <= list[i].col_hi; col++) begin
            int row = bht_detector::bin_row(list[i], c.k, col);
            int key = 1024 * list[i].sector + 32 * row + col;
            if (row < 0) continue;
            if (!masks.exists(key)) masks[key] = 0;
            masks[key] |= 1 << list[i].layer;
          end
        end
      end
      foreach (masks[key]) if (popcount(masks[key]) > best) best = popcount(masks[key]);
      if (best >= c.peak_threshold) good++;
      else if (n < 400) $display("lost: best %0d %s", best, track.describe());
    end
    $display(
        "geometry: K %0d, %0d of %0d tracks reach the threshold in one bin, %0.2f copies per stub",
        c.k, good, total, real'(copies) / stubs);
    if (total == 0 || good < 0.98 * total)
      env.fail($sformatf("%0d of %0d tracks reach the threshold, 98%% required", good, total));
  endtask
endclass

// checks every event of a run left once, clean and in order
class bht_physics_test extends bht_test;
  function new(bht_env env, string name);
    super.new(env, name);
  endfunction

  function void check_clean(bht_event events[$]);
    foreach (events[i]) begin
      bht_out_event out = output_of(events[i].id);
      if (out == null) begin
        env.fail($sformatf("no output for event %0d", events[i].id));
        continue;
      end
      if (out.link_error != 0 || out.resync)
        env.fail($sformatf(
                 "event %0d: link errors %05h resync %0d", events[i].id, out.link_error, out.resync
                 ));
      if (i > 0 && output_of(
              events[i-1].id
          ) != null && out.start_cycle != output_of(
              events[i-1].id
          ).start_cycle + PeriodCycles)
        env.fail($sformatf(
                 "event %0d frames not one period after the previous event's", events[i].id));
    end
  endfunction

  function real efficiency(bht_event events[$], bit print_misses, output int found,
                           output int considered);
    found = 0;
    considered = 0;
    foreach (events[i])
    found += match_tracks(events[i], output_of(events[i].id), print_misses, considered);
    return considered ? 100.0 * found / considered : 0.0;
  endfunction

  virtual task run();
  endtask
endclass

class bht_random_test extends bht_physics_test;
  function new(bht_env env);
    super.new(env, "random");
  endfunction

  task run();
    longint   first;
    bht_event events[$];
    int found, considered;
    int tracks[$];
    start(first);
    for (int i = 0; i < 200; i++)
      events.push_back(env.gen.physics_event(
                       urange(0, 10), urange(0, 3), urange(1, 4), urange(0, 80)));
    send_all(first, events);
    env.drain();
    check_clean(events);
    $display("random: %0d events, efficiency %0.1f%% (%0d of %0d), %0d output tracks",
             events.size(), efficiency(events, 0, found, considered), found, considered,
             output_tracks(events));
  endtask

  function int output_tracks(bht_event events[$]);
    int n = 0;
    foreach (events[i])
    if (output_of(events[i].id) != null) n += output_of(events[i].id).tracks.size();
    return n;
  endfunction
endclass

class bht_full_occupancy_test extends bht_physics_test;
  int event_count = 2000;

  function new(bht_env env);
    super.new(env, "full_occupancy");
  endfunction

  task run();
    longint   first;
    bht_event events[$];
    int truncated_events, total_tracks, stubs;
    void'($value$plusargs("EVENTS=%d", event_count));
    env.watchdog_limit = 40000 + PeriodCycles * (event_count + 20);
    start(first);
    for (int i = 0; i < event_count; i++) begin
      events.push_back(env.gen.full_event(urange(0, 12)));
      stubs += events[$].stub_count();
      if (events[$].stub_count() != NumLinks * StubsPerFrame) env.fail("event not full");
    end
    send_all(first, events);
    env.drain();
    check_clean(events);
    foreach (events[i]) begin
      bht_out_event out = output_of(events[i].id);
      if (out == null) continue;
      if (out.truncated != 0) truncated_events++;
      total_tracks += out.tracks.size();
    end
    if (env.checked_events != event_count)
      env.fail($sformatf("%0d of %0d events left the block", env.checked_events, event_count));
    $display(
        "full occupancy: %0d events, %0d stubs, %0d frames and %0d words checked, %0d events with truncation, %0d tracks, latency %0d to %0d cycles",
        event_count, stubs, env.scoreboard.frames_checked, env.scoreboard.words_checked,
        truncated_events, total_tracks, env.latency_min, env.latency_max);
  endtask
endclass

class bht_latency_test extends bht_physics_test;
  function new(bht_env env);
    super.new(env, "latency");
  endfunction

  task run();
    longint   first;
    bht_event events[$];
    start(first);
    for (int i = 0; i < 60; i++) begin
      case (i % 4)
        0: events.push_back(env.gen.empty_event());
        1: events.push_back(env.gen.full_event(8));
        2: events.push_back(env.gen.physics_event(1, 0, 0, 0));
        default: events.push_back(env.gen.full_event(0));
      endcase
    end
    send_all(first, events);
    env.drain();
    check_clean(events);
    if (env.checked_events != events.size())
      env.fail($sformatf("%0d of %0d events latency-checked", env.checked_events, events.size()));
    if (env.latency_min != env.latency_max || env.latency_max > MaxLatency)
      env.fail("latency not constant");
    $display(
        "latency: %0d sparse and full events, trailer %0d to %0d cycles after the period start, bound %0d",
        env.checked_events, env.latency_min, env.latency_max, MaxLatency);
  endtask
endclass

class bht_efficiency_test extends bht_physics_test;
  int boundary_considered;
  int boundary_missed;
  int lost;
  int duplicated;

  function new(bht_env env);
    super.new(env, "efficiency");
  endfunction

  // output tracks go to the nearest truth track within 24 q/pt units and 384 phi units, and a
  // truth track is found when exactly one output track goes to it
  function int match_unique(bht_event ev, bht_out_event out, ref int considered);
    int assigned[];
    int found = 0;
    assigned = new[ev.tracks.size()];
    foreach (assigned[t]) assigned[t] = 0;
    if (out != null) begin
      foreach (out.tracks[i]) begin
        int best = -1;
        real best_distance = 0.0;
        foreach (ev.tracks[t]) begin
          real dq = real'(out.tracks[i].qpt) - 8.0 * ev.tracks[t].qpt_value;
          real dphi = real'(out.tracks[i].phi0) - ev.tracks[t].phi0;
          real dtanl = real'(out.tracks[i].tanl) - 512.0 * ev.tracks[t].tanl;
          real distance = dq * dq / 576.0 + dphi * dphi / 147456.0 + dtanl * dtanl / 4096.0;
          if (dq > 24.0 || dq < -24.0 || dphi > 384.0 || dphi < -384.0) continue;
          if (best < 0 || distance < best_distance) begin
            best = t;
            best_distance = distance;
          end
        end
        if (best >= 0) assigned[best]++;
      end
    end
    foreach (ev.tracks[t]) begin
      bht_track_truth track = ev.tracks[t];
      bit boundary = env.gen.boundary_distance(track) < 1.0;
      string outcome = "lost";
      if (track.layer_count() < 5) continue;
      considered++;
      if (boundary) boundary_considered++;
      if (assigned[t] == 1) begin
        found++;
        continue;
      end
      if (boundary) boundary_missed++;
      if (assigned[t] == 0) begin
        lost++;
      end else begin
        duplicated++;
        outcome = $sformatf("duplicated (%0d output tracks)", assigned[t]);
      end
      if (boundary) outcome = {outcome, " at a boundary"};
      $display("miss: event %0d %s, %s", ev.id, outcome, track.describe());
    end
    return found;
  endfunction

  task run();
    longint   first;
    bht_event events[$];
    int found = 0, considered = 0;
    real value;
    start(first);

    // tracks over the whole phi and eta range, and half of them on a sector boundary
    env.gen.boundary_fraction = 0.5;
    for (int i = 0; i < 100; i++) events.push_back(env.gen.physics_event(6, 0, 0, 200));
    env.model.keep_history = $test$plusargs("SHARED_STUBS");
    send_all(first, events);
    env.drain();
    if (env.model.keep_history) shared_stub_report(events);
    check_clean(events);
    foreach (events[i]) found += match_unique(events[i], output_of(events[i].id), considered);
    value = considered ? 100.0 * found / considered : 0.0;
    $display(
        "efficiency: %0.1f%% (%0d of %0d tracks with 5 or more layers, 200 noise stubs), target 95%%",
        value, found, considered);
    $display(
        "efficiency: %0d tracks lost, %0d duplicated; %0d of %0d tracks near a sector boundary missed",
        lost, duplicated, boundary_missed, boundary_considered);
    if (value < 95.0) env.fail($sformatf("efficiency %0.1f%% below the 95%% target", value));
  endtask
endclass

class bht_vertex_test extends bht_physics_test;
  function new(bht_env env);
    super.new(env, "vertex");
  endfunction

  task run();
    longint   first;
    bht_event events[$];
    int good, total;
    int spread[4] = '{default: 0};
    if (!env.vertex_en) begin
      $display("vertex: skipped, this build has no vertex histogrammer (VertexEnable = 0)");
      $display("TEST SKIPPED");
      $finish;
    end
    start(first);
    for (int i = 0; i < 100; i++) events.push_back(env.gen.physics_event(20, 2, 4, 30));
    send_all(first, events);
    env.drain();
    check_clean(events);
    foreach (events[i]) begin
      bht_out_event out = output_of(events[i].id);
      int truth = (int'($floor(events[i].vertex_z[0])) + 1024) >>> 3;
      int distance;
      if (out == null) continue;
      total++;
      distance = out.vertex_bin - truth;
      if (distance < 0) distance = -distance;
      spread[distance > 3 ? 3 : distance]++;
      if (out.vertex_tagged && distance <= 2) good++;
      else
        $display("miss: event %0d vertex bin %0d tagged %0d, truth %0d (z %0.1f), %0d tracks",
                 events[i].id, out.vertex_bin, out.vertex_tagged, truth, events[i].vertex_z[0],
                 out.tracks.size());
    end
    $display("vertex: bin within 2 of truth in %0d of %0d events (%0.1f%%), target 95%%", good,
             total, total ? 100.0 * good / total : 0.0);
    $display("vertex: %0d events at distance 0, %0d at 1, %0d at 2, %0d further", spread[0],
             spread[1], spread[2], spread[3]);
    if (good < 0.95 * total || total == 0) env.fail("vertex target missed");
  endtask
endclass

// one fault per event, two clean events on either side
class bht_link_errors_test extends bht_physics_test;
  function new(bht_env env);
    super.new(env, "link_errors");
  endfunction

  task run();
    longint first;
    bht_event events[$];
    bht_fault faults[int];
    int error_link[int];
    int counter_kind[int];
    int disabled_event;
    int late_event;
    int index;
    bit [31:0] data;
    bht_config c;
    start(first);
    for (int i = 0; i < 36; i++) events.push_back(env.gen.physics_event(3, 0, 0, 40));

    // event index, fault, counter kind (-1 for none)
    faults[2] = new(FaultCrc, 3, 0, 7);
    counter_kind[2] = 4;
    faults[5] = new(FaultMissing, 5);
    counter_kind[5] = 0;
    faults[8] = new(FaultShift, 9, 0, Skew + 1);
    counter_kind[8] = 0;
    faults[11] = new(FaultTimeout, 11, 5, 12);
    counter_kind[11] = 2;
    faults[14] = new(FaultFramingCtrl, 13, 7);
    counter_kind[14] = 3;
    faults[17] = new(FaultFramingTrailer, 15, 17);
    counter_kind[17] = 3;
    faults[20] = new(FaultMisaligned, 2, 0, 1);
    counter_kind[20] = 1;
    faults[23] = new(FaultLinkId, 4, 0, 0);
    counter_kind[23] = 1;
    late_event = 26;
    disabled_event = 29;
    faults[29] = new(FaultCrc, 6, 0, 3);

    foreach (events[i]) begin
      bht_fault list[$];
      if (faults.exists(i)) list.push_back(faults[i]);
      if (i == late_event) env.phy.skew[7] = Skew;
      env.send_faults(first + PeriodCycles * i, events[i], list);
    end

    // mask link 6 for exactly one event
    c = env.active.copy();
    env.wait_until(first + PeriodCycles * (disabled_event - 1) + 2);
    c.link_enable[6] = 1'b0;
    env.write(AddrStageBase, c.word(0));
    env.write(AddrCtrl, 32'h1);
    env.wait_until(first + PeriodCycles * disabled_event + 2);
    c.link_enable[6] = 1'b1;
    env.write(AddrStageBase, c.word(0));
    env.write(AddrCtrl, 32'h1);

    // counters settle while clean events keep the links busy
    fillers(first + PeriodCycles * events.size(), 30);
    env.wait_until(first + PeriodCycles * (events.size() - 1) + env.latency + 40);

    foreach (events[i]) begin
      bht_out_event out = output_of(events[i].id);
      bit [17:0] expected = '0;
      if (out == null) begin
        env.fail($sformatf("no output for event %0d", events[i].id));
        continue;
      end
      if (faults.exists(i) && i != disabled_event) expected[faults[i].link] = 1'b1;
      if (out.link_error != expected)
        env.fail($sformatf(
                 "event %0d (index %0d): link errors %05h, expected %05h",
                 events[i].id,
                 i,
                 out.link_error,
                 expected
                 ));
      if (out.id != events[i].id)
        env.fail($sformatf("event %0d left with id %0d", events[i].id, out.id));
    end

    foreach (counter_kind[i]) begin
      int link = faults[i].link;
      for (int k = 0; k < NumErrorKinds; k++) begin
        bit [31:0] expected = (k == counter_kind[i]) ? 1 : 0;
        env.read_check(16'(AddrLinkCountBase + 32 * link + 4 * k), expected, $sformatf(
                       "link %0d error counter %0d", link, k));
      end
    end
    for (int k = 0; k < NumErrorKinds; k++) begin
      env.read_check(16'(AddrLinkCountBase + 32 * 6 + 4 * k), 0, "disabled link counter");
      env.read_check(16'(AddrLinkCountBase + 32 * 7 + 4 * k), 0, "late link counter");
    end
    env.drain();
    $display("link errors: %0d faulted events checked", faults.size());
  endtask
endclass

// lock scenarios, each from its own reset
class bht_lock_test extends bht_physics_test;
  longint base;

  function new(bht_env env);
    super.new(env, "lock");
  endfunction

  // traffic from start for a number of periods, ids from id
  function void traffic(longint start, int count, int tracks = 2);
    for (int i = 0; i < count; i++)
    env.send(start + PeriodCycles * i, env.gen.physics_event(tracks, 0, 0, 20));
  endfunction

  function void set_skews(int skews[NumLinks]);
    foreach (skews[l]) env.phy.skew[l] = skews[l];
  endfunction

  // fresh reset with silent links
  task fresh_reset();
    int zero[NumLinks] = '{default: 0};
    env.phy.flush();
    set_skews(zero);
    env.reset(4);
    env.wait_cycles(4);
  endtask

  function void expect_link_errors(longint from, longint to, bit [17:0] expected, string what);
    int seen = 0;
    foreach (env.monitor.events[i]) begin
      bht_out_event out = env.monitor.events[i];
      if (out.start_cycle < from || out.start_cycle >= to) continue;
      if (!env.t0_of_id.exists(int'(out.id))) continue;
      seen++;
      if (out.link_error != expected)
        env.fail(
            $sformatf(
            "%s: event %0d link errors %05h, expected %05h", what, out.id, out.link_error, expected
            ));
    end
    if (seen == 0) env.fail($sformatf("%s: no event left the block", what));
    else $display("lock: %s, %0d events checked", what, seen);
  endfunction

  task phases();
    int skews[NumLinks];
    longint start, period_base, from;
    foreach (skews[l]) skews[l] = l % (Skew + 1);
    fresh_reset();
    set_skews(skews);
    from = env.cycle;
    period_base = env.cycle + 40;
    traffic(period_base, 36 * 12 + 4, 1);
    for (int phase = 0; phase < PeriodCycles; phase++) begin
      longint cluster = period_base + PeriodCycles * (12 * phase + 2);
      longint rise = cluster + phase - 2;
      env.schedule_reset(rise - 3, rise);
    end
    env.wait_until(period_base + PeriodCycles * (36 * 12 + 4));
    env.wait_cycles(env.latency + 40);
    expect_link_errors(from, env.cycle, '0, "reset released at every phase of a skewed cluster");
  endtask

  task early_link();
    int skews[NumLinks] = '{default: 0};
    longint start, from;
    fresh_reset();
    skews[4] = -12;
    set_skews(skews);
    start = env.cycle + 40;
    from  = env.cycle;
    traffic(start, 8);
    env.wait_until(start + PeriodCycles * 8 + env.latency + 10);
    expect_link_errors(from, env.cycle, 18'(1 << 4), "one link 12 cycles early");
  endtask

  task out_of_phase();
    int skews[NumLinks];
    longint start, from;
    fresh_reset();
    foreach (skews[l]) skews[l] = (l < 9) ? 0 : 4;
    skews[0] = -6;
    set_skews(skews);
    start = env.cycle + 40;
    from  = env.cycle;
    traffic(start, 8);
    env.wait_until(start + PeriodCycles * 8 + env.latency + 10);
    expect_link_errors(from, env.cycle, 18'(1 << 0), "one link at phase 30 against 36 and 40");
  endtask

  task slipped_link();
    longint start, from;
    bit [31:0] data;
    fresh_reset();
    start = env.cycle + 40;
    from  = env.cycle;
    for (int i = 0; i < 8; i++) begin
      bht_event ev = env.gen.physics_event(2, 0, 0, 20);
      bht_fault list[$];
      bht_fault fault = new(FaultMisaligned, 11, 0, 16'hFFFF);
      list.push_back(fault);
      env.send_faults(start + PeriodCycles * i, ev, list);
    end
    env.wait_until(start + PeriodCycles * 8 + env.latency + 10);
    expect_link_errors(from, env.cycle, 18'(1 << 11), "one link slipped by one event at lock time");
    env.read_check(16'(AddrLinkCountBase + 32 * 11 + 4), 7, "slipped link misaligned count");
    env.read_check(AddrResyncCount, 0, "resynchronizations with one slipped link");
  endtask

  task id_jump();
    longint start, from;
    int jump_index = 4;
    bit [15:0] jump_id;
    fresh_reset();
    start = env.cycle + 40;
    from  = env.cycle;
    for (int i = 0; i < 8; i++) begin
      bht_event ev = env.gen.physics_event(2, 0, 0, 20);
      if (i == jump_index) begin
        env.gen.next_id += 16'd1000;
        ev.id += 16'd1000;
        env.gen.next_id = ev.id + 1;
        jump_id = ev.id;
      end
      env.send(start + PeriodCycles * i, ev);
    end
    env.wait_until(start + PeriodCycles * 8 + env.latency + 10);
    expect_link_errors(from, env.cycle, '0, "all links jump id");
    foreach (env.monitor.events[i]) begin
      bht_out_event out = env.monitor.events[i];
      if (out.start_cycle < from || !env.t0_of_id.exists(int'(out.id))) continue;
      if (out.resync != (out.id == jump_id))
        env.fail($sformatf("event %0d resync flag %0d", out.id, out.resync));
    end
    env.read_check(AddrResyncCount, 1, "resynchronizations after one id jump");
  endtask

  task silent_links();
    longint start, from;
    bht_config c = new();
    bit [31:0] data;
    fresh_reset();
    start = env.cycle + 40;
    from  = env.cycle;
    for (int i = 0; i < 14; i++) begin
      bht_event ev = env.gen.physics_event(2, 0, 0, 20);
      bht_fault list[$];
      for (int l = 0; l < 10; l++) begin
        bht_fault fault = new(FaultMissing, l);
        list.push_back(fault);
      end
      env.send_faults(start + PeriodCycles * i, ev, list, i >= 6);
    end
    env.wait_until(start + PeriodCycles * 3);
    env.read(AddrStatus, data);
    if (data[0]) env.fail("locked with ten of eighteen links silent");
    c.link_enable = 18'h3FC00;
    env.write(AddrStageBase, c.word(0));
    env.write(AddrCtrl, 32'h1);
    env.read_check(AddrActiveBase, 32'h3FC00, "link enable applied at once while unlocked");
    env.wait_until(start + PeriodCycles * 14 + env.latency + 10);
    expect_link_errors(from, env.cycle, '0, "ten silent links masked while unlocked");
    env.write(AddrStageBase, 32'h3FFFF);
    env.write(AddrCtrl, 32'h1);
  endtask

  task relock();
    longint start, from, relock_cycle;
    bit [31:0] data;
    fresh_reset();
    start = env.cycle + 40;
    from  = env.cycle;
    traffic(start, 16);
    env.wait_until(start + PeriodCycles * 7 + 11);
    env.write(AddrCtrl, 32'h2);
    relock_cycle = env.cycle;
    env.wait_until(start + PeriodCycles * 16 + env.latency + 10);
    foreach (env.monitor.events[i]) begin
      bht_out_event out = env.monitor.events[i];
      if (out.start_cycle > relock_cycle + 2 && out.start_cycle < relock_cycle + PeriodCycles * 3)
        env.fail(
            $sformatf(
            "event %0d left %0d cycles after the re-lock", out.id, out.start_cycle - relock_cycle));
    end
    expect_link_errors(from, env.cycle, '0, "re-lock in mid-traffic");
    env.read_check(AddrLockCount, 2, "locks after a re-lock");
  endtask

  task run();
    env.monitor.allow_cut = 1;
    env.watchdog_limit = 100000;
    env.wait_until(8);

    // a table is not reset, so the stubs need entries written before they are looked up
    env.program_table();
    phases();
    early_link();
    out_of_phase();
    slipped_link();
    id_jump();
    silent_links();
    relock();
    env.phy.flush();
  endtask
endclass

// reset in mid-traffic and transfers in the first cycle out of reset
class bht_reset_test extends bht_physics_test;
  function new(bht_env env);
    super.new(env, "reset");
  endfunction

  task run();
    longint first, rise, out_of_reset;
    bht_event events[$];
    bht_apb_item item;
    env.monitor.allow_cut = 1;
    start(first);
    for (int i = 0; i < 20; i++) events.push_back(env.gen.physics_event(3, 0, 0, 30));
    send_all(first, events);

    // reset while frames leave, then traffic from the first cycle out of reset
    env.wait_until(first + env.latency + 5 * PeriodCycles - 20);
    rise = env.cycle + 6;
    out_of_reset = rise + 2;
    env.schedule_reset(env.cycle + 1, rise);
    env.wait_until(env.cycle + 1);
    env.phy.flush();
    item = new();
    item.addr = AddrId;
    env.apb.post(item);
    for (int i = 0; i < 8; i++)
      env.send(out_of_reset + PeriodCycles * i, env.gen.physics_event(3, 0, 0, 30), i > 0);
    while (!item.done) env.wait_cycles(1);
    if (item.done_cycle != out_of_reset || item.rdata != SpecIdValue || item.slverr)
      env.fail($sformatf(
               "read pending over reset completed at cycle %0d with %h, expected cycle %0d",
               item.done_cycle,
               item.rdata,
               out_of_reset
               ));
    env.drain();
    foreach (env.monitor.events[i]) begin
      bht_out_event out = env.monitor.events[i];
      if (out.start_cycle > env.reset_from[$] && out.start_cycle < out_of_reset + PeriodCycles + env.latency - 33)
        env.fail($sformatf(
                 "event %0d left at cycle %0d, before the first event after reset could",
                 out.id,
                 out.start_cycle
                 ));
    end
    $display("reset: reset at cycle %0d, access and headers in the first cycle out of reset at %0d",
             env.reset_from[$], out_of_reset);
  endtask
endclass

// commits under traffic and a table entry rewritten between events
class bht_config_test extends bht_physics_test;
  function new(bht_env env);
    super.new(env, "config");
  endfunction

  task run();
    longint first;
    bht_event events[$];
    bht_config c;
    bit [31:0] data;
    int pair, index;
    bht_module m;
    word_t entry;
    start(first);
    for (int i = 0; i < 40; i++) events.push_back(env.gen.full_event(8));
    send_all(first, events);

    // commits in consecutive periods with changing settings
    c = env.active.copy();
    for (int i = 0; i < 8; i++) begin
      env.wait_until(first + PeriodCycles * (4 + i) + 3 + (i % 3) * 9);
      c.k = env.detector.cfg.k + 200 * (i % 3) - 200;
      c.peak_threshold = 4 + (i % 3 == 1);
      c.min_layers = 3 + i % 2;
      c.bend_tol = 32 + 8 * (i % 2);
      env.write(AddrStageBase + 4, c.word(1));
      env.write(AddrCtrl, 32'h1);
    end

    // both halves of a table entry rewritten while stubs use it
    m = env.detector.modules[10];
    pair = m.link / 2;
    index = 128 * (m.link % 2) + m.local_id;
    m.phi_origin = (m.phi_origin + 64) % 16384;
    entry = m.entry();
    env.wait_until(first + PeriodCycles * 16 + 5);
    env.write(16'(AddrLutBase + AddrLutPairStride * pair + 8 * index), entry[31:0]);
    env.write(16'(AddrLutBase + AddrLutPairStride * pair + 8 * index + 4), entry[63:32]);
    env.read_check(16'(AddrLutBase + AddrLutPairStride * pair + 8 * index), entry[31:0],
                   "rewritten entry, low word");
    env.read_check(16'(AddrLutBase + AddrLutPairStride * pair + 8 * index + 4), entry[63:32],
                   "rewritten entry, high word");
    env.wait_until(first + PeriodCycles * 24 + 20);
    env.write(16'(AddrLutBase + AddrLutPairStride * pair + 8 * index), 32'h0);
    env.write(16'(AddrLutBase + AddrLutPairStride * pair + 8 * index + 4), 32'h0);
    env.drain();
    check_clean(events);
    $display("config: 8 commits in consecutive periods and two table rewrites under full traffic");
  endtask
endclass

// saturation and a clear that meets an increment
class bht_counters_test extends bht_physics_test;
  function new(bht_env env);
    super.new(env, "counters");
  endfunction

  task run();
    longint first;
    bht_config c = env.detector.cfg.copy();
    int events = 240;
    bit [31:0] data;
    c.bend_tol = 0;
    env.watchdog_limit = 40000 + PeriodCycles * (events + 40);
    start(first, c);

    // every stub has an odd estimate, so an empty column range
    for (int i = 0; i < events; i++) begin
      bht_event ev = env.gen.new_event();
      for (int l = 0; l < NumLinks; l++) begin
        for (int k = 0; k < StubsPerFrame; k++) begin
          bht_stub stub = env.detector.noise_stub(l);
          stub.bend = 1 + 2 * urange(-8, 6);
          ev.link_stubs[l].push_back(stub);
        end
      end
      ev.finalize();
      env.send(first + PeriodCycles * i, ev);
    end
    fillers(first + PeriodCycles * events, 20);
    env.wait_until(first + PeriodCycles * (events - 1) + env.latency + 40);
    env.read_check(AddrBendDropCount, 32'hFFFF, "bend-filter drops after 69120 stubs");

    // clear in the period where events still count
    env.write(AddrCtrl, 32'h4);
    env.wait_cycles(env.latency + PeriodCycles);
    env.read(AddrEventCount, data);
    if (data > 12) env.fail($sformatf("event counter %0d after a clear", data));
    env.drain();
    $display("counters: bend-filter drops saturate at 65535, clear under traffic");
  endtask
endclass

class bht_apb_test extends bht_physics_test;
  function new(bht_env env);
    super.new(env, "apb");
  endfunction

  // BUILD of each build, fields from the register map and L from the latency table
  function bit [31:0] build_word();
    bit [31:0] units = {30'd0, env.vertex_en, env.estimator_en};
    if (ReducedSize) return (env.estimator_en ? 32'h00A7_0400 : 32'h0096_0400) | units;
    return (env.estimator_en ? 32'h013B_0800 : 32'h012A_0800) | units;
  endfunction

  task read_all_counters(bit expect_zero);
    bit [31:0] data;
    for (int l = 0; l < NumLinks; l++)
      for (int k = 0; k < NumErrorKinds; k++) begin
        env.read(16'(AddrLinkCountBase + 32 * l + 4 * k), data);
        if (expect_zero && data != 0) env.fail($sformatf("link %0d counter %0d reads %0d", l, k, data));
      end
    for (int s = 0; s < NumSectors; s++) begin
      env.read(16'(AddrTruncCountBase + 4 * s), data);
      if (expect_zero && data != 0) env.fail($sformatf("truncation counter %0d reads %0d", s, data));
      env.read(16'(AddrOverflowCountBase + 4 * s), data);
      if (expect_zero && data != 0) env.fail($sformatf("overflow counter %0d reads %0d", s, data));
    end
    for (int a = AddrBendDropCount; a <= AddrDupDropCount; a += 4) begin
      env.read(16'(a), data);
      if (expect_zero && data != 0) env.fail($sformatf("counter %h reads %0d", a, data));
    end
  endtask

  // STATUS in a loop until a field reaches a value
  task poll_status(int bit_index, bit value, string what);
    bit [31:0] data;
    for (int n = 0; n < 200; n++) begin
      env.read(AddrStatus, data, n % 2);
      if (data[bit_index] == value) return;
    end
    env.fail($sformatf("STATUS bit %0d not %0d after 200 reads: %s", bit_index, value, what));
  endtask

  task expect_status(bit [1:0] flags, string what);
    bit [31:0] data;
    env.read(AddrStatus, data);
    if (data[15:0] != 16'(flags))
      env.fail($sformatf("%s: STATUS reads %h, expected COMMIT_PENDING %0d and LOCKED %0d", what,
                         data, flags[1], flags[0]));
  endtask

  task run();
    bit [31:0] data, status_early, status_late, old_word;
    bht_config c = new();
    bht_config next;
    longint first, second, relock_cycle, t0;
    env.wait_until(10);

    // reset values
    env.read_check(AddrId, 32'h4248_5401, "ID");
    env.read_check(AddrBuild, build_word(), "BUILD");
    for (int i = 0; i < NumStageWords; i++) begin
      env.read_check(16'(AddrStageBase + 4 * i), c.word(i), $sformatf(
                     "staging word %0d reset value", i));
      env.read_check(16'(AddrActiveBase + 4 * i), c.word(i), $sformatf(
                     "active word %0d reset value", i));
    end
    env.read_check(AddrCtrl, 0, "CTRL");
    env.read_check(AddrStatus, 0, "STATUS");
    read_all_counters(1);

    // errors
    env.write(16'h0018, 32'h1, 4'hF, 0, 1);
    env.read(16'h0018, data, 0, 1);
    env.read(16'h0300, data, 0, 1);
    env.read(16'h0870, data, 0, 1);
    env.write(AddrId, 32'h0, 4'hF, 0, 1);
    env.write(AddrBuild, 32'h0, 4'hF, 0, 1);
    env.write(AddrStatus, 32'h0, 4'hF, 0, 1);
    env.write(AddrActiveBase, 32'h0, 4'hF, 0, 1);
    env.write(AddrBendDropCount, 32'h0, 4'hF, 0, 1);
    env.write(AddrDupDropCount, 32'h0, 4'hF, 0, 1);
    env.write(16'h0900, 32'h0, 4'hF, 0, 1);
    env.write(AddrStageBase + 4, 32'h1234_5678, 4'b0011, 0, 1);
    env.read_check(AddrStageBase + 4, c.word(1), "staging word after a partial write");
    env.write(16'(AddrLutBase + AddrLutPairStride * 9), 32'h0, 4'hF, 0, 1);

    // staging words hold their fields, with gaps and back to back
    for (int i = 0; i < NumStageWords; i++)
      env.write(16'(AddrStageBase + 4 * i), 32'hFFFF_FFFF, 4'hF, i % 3);
    for (int i = 0; i < NumStageWords; i++)
      env.read_check(16'(AddrStageBase + 4 * i), bht_config::word_mask(i), "staging word of ones");
    for (int i = 0; i < NumStageWords; i++) env.write(16'(AddrStageBase + 4 * i), c.word(i));

    // table entries through the holding register
    for (int p = 0; p < NumPairs; p++) begin
      bit [15:0] addr = 16'(AddrLutBase + AddrLutPairStride * p + 8 * (17 * p + 3));
      bit [31:0] low = $urandom;
      bit [31:0] high = $urandom;
      env.write(addr, low);
      env.write(addr + 4, high, 4'hF, 2);
      env.read_check(addr, low, "table low word");
      env.read_check(addr + 4, high, "table high word");
    end

    // reads under traffic
    start(first);
    for (int i = 0; i < 12; i++)
      env.send(first + PeriodCycles * i, env.gen.physics_event(3, 0, 0, 30));
    for (int i = 0; i < 40; i++) begin
      env.read(16'(AddrLutBase + AddrLutPairStride * (i % 9) + 8 * ($urandom % 256) + 4 * (i % 2)),
               data);
      env.read(AddrStatus, data);
    end
    env.read_check(AddrBuild, build_word(), "BUILD under traffic");
    env.drain();
    read_all_counters(0);

    // more traffic in step with the free-running timer, every event checked by the model only,
    // because a re-lock below cuts frames
    second = first + PeriodCycles * ((env.cycle + 40 - first) / PeriodCycles + 1);
    for (int i = 0; i < 50; i++)
      env.send(second + PeriodCycles * i, env.gen.physics_event(3, 0, 0, 30), 0);

    // STATUS on every phase of the period
    env.wait_until(second + PeriodCycles);
    for (int i = 0; i < 60; i++) env.read(AddrStatus, data, $urandom % 2);

    // EVENT_ID around its update cycle, T0 + D + 41
    t0 = second + PeriodCycles * ((env.cycle + PeriodCycles - second) / PeriodCycles);
    env.wait_until(t0 + Skew + SpecStatusIdDelay - 3);
    env.read(AddrStatus, status_early);
    env.read(AddrStatus, status_late);
    if (status_late[31:16] != status_early[31:16] + 16'd1)
      env.fail($sformatf("EVENT_ID %0d at T0 + D + 40 and %0d at T0 + D + 42 of period %0d",
                         status_early[31:16], status_late[31:16], t0));
    env.wait_until(t0 + PeriodCycles + Skew + SpecStatusIdDelay - 2);
    env.read(AddrStatus, data);
    if (data[31:16] != status_late[31:16] + 16'd1)
      env.fail($sformatf("EVENT_ID %0d at T0 + D + 41 of period %0d, expected %0d", data[31:16],
                         t0 + PeriodCycles, status_late[31:16] + 16'd1));

    // commit and clear in one write while locked
    next = env.active.copy();
    next.vertex_window = 6;
    env.write(16'(AddrStageBase + 4 * 7), next.word(7));
    old_word = env.active.word(7);
    env.write(AddrCtrl, 32'h5);
    expect_status(2'b11, "commit with clear");
    env.read_check(AddrLockCount, 0, "locks after a clear");
    env.read_check(16'(AddrActiveBase + 4 * 7), old_word, "active word 7 while the commit waits");
    poll_status(1, 0, "commit with clear");
    env.read_check(16'(AddrActiveBase + 4 * 7), next.word(7), "active word 7 after the commit");
    env.active = next.copy();

    // commit, re-lock and clear in one write while locked
    env.monitor.allow_cut = 1;
    env.wait_cycles(2 * PeriodCycles + $urandom % PeriodCycles);
    next = env.active.copy();
    next.vertex_window = 2;
    env.write(16'(AddrStageBase + 4 * 7), next.word(7));
    old_word = env.active.word(7);
    env.write(AddrCtrl, 32'h7);
    relock_cycle = env.cycle;
    expect_status(2'b11, "two cycles after commit, re-lock and clear");
    expect_status(2'b10, "four cycles after commit, re-lock and clear");
    env.read_check(16'(AddrActiveBase + 4 * 7), old_word, "active word 7 during the re-lock");
    env.read_check(AddrLockCount, 0, "locks after commit, re-lock and clear");
    poll_status(0, 1, "lock after commit, re-lock and clear");
    env.read(AddrStatus, data);
    if (!data[1]) env.fail("commit of a write of 7 applied before the first period after the lock");
    poll_status(1, 0, "commit of a write of 7");
    env.read_check(16'(AddrActiveBase + 4 * 7), next.word(7), "active word 7 after the re-lock");
    env.read_check(AddrLockCount, 1, "locks after the re-lock");
    env.active = next.copy();
    $display("apb: write of 7 at cycle %0d, locked again and committed by cycle %0d", relock_cycle,
             env.cycle);

    // re-locks that drop an event one cycle before, at and one cycle after its EVENT_ID update
    for (int delta = -1; delta <= 1; delta++) begin
      int offset = int'(SpecStatusIdDelay) + delta;
      t0 = second + PeriodCycles * ((env.cycle + PeriodCycles - second) / PeriodCycles);
      env.wait_until(t0 + Skew + offset - 5);
      env.write(AddrCtrl, 32'h2);
      env.read(AddrStatus, status_early);
      env.read(AddrStatus, status_late);
      $display("apb: re-lock effective at T0 + D + %0d, EVENT_ID %0d before and %0d after", offset,
               status_early[31:16], status_late[31:16]);
      poll_status(0, 1, "lock after a re-lock");
    end
    env.drain();
    read_all_counters(0);

    // the same writes while unlocked, where a commit applies at once
    env.write(AddrCtrl, 32'h2);
    env.wait_cycles(4);
    expect_status(2'b00, "re-lock without traffic");
    next = env.active.copy();
    next.vertex_window = 5;
    env.write(16'(AddrStageBase + 4 * 7), next.word(7));
    env.write(AddrCtrl, 32'h5);
    expect_status(2'b00, "commit with clear while unlocked");
    env.read_check(16'(AddrActiveBase + 4 * 7), next.word(7), "commit with clear while unlocked");
    read_all_counters(1);
    next.vertex_window = 4;
    env.write(16'(AddrStageBase + 4 * 7), next.word(7));
    env.write(AddrCtrl, 32'h7);
    expect_status(2'b00, "commit, re-lock and clear while unlocked");
    env.read_check(16'(AddrActiveBase + 4 * 7), next.word(7),
                   "commit, re-lock and clear while unlocked");
    env.wait_cycles(4);
    expect_status(2'b00, "after commit, re-lock and clear while unlocked");
    read_all_counters(1);
    env.active = next.copy();
    env.read_check(AddrBuild, build_word(), "BUILD at the end");
    $display("apb: reset values, errors, staging fields, table access, STATUS and control writes");
  endtask
endclass

// directed hough cases built from the inverse of the bin function
class bht_hough_test extends bht_physics_test;
  function new(bht_env env, string name);
    super.new(env, name);
  endfunction

  // a stub of a link whose only copy goes to a sector
  function bht_stub link_stub(int link, int sector, bht_config c);
    bht_module list[$] = env.detector.by_link[link];
    list.shuffle();
    foreach (list[i]) begin
      bht_module m = list[i];
      for (int attempt = 0; attempt < 40; attempt++) begin
        bht_stub stub = new();
        bht_copy copies[$];
        stub.link = link;
        stub.module_id = m.local_id;
        stub.layer = m.layer;
        stub.strip = $urandom % m.strips;
        stub.column = $urandom % 32;
        stub.bend = urange(-6, 6);
        env.detector.copies(stub, c, copies);
        foreach (copies[n]) if (copies[n].sector == sector) return stub;
      end
    end
    return null;
  endfunction

  // copies per sector in an event, in intake order, and the last one
  function int copies_to(bht_event ev, int sector, bht_config c);
    int n = 0;
    for (int u = 0; u < StubCycles; u++) begin
      for (int p = 0; p < NumPairs; p++) begin
        int l = 2 * p + u % 2;
        int k = u / 2;
        bht_copy copies[$];
        if (ev.slots[l][k] == null) continue;
        env.detector.copies(ev.slots[l][k], c, copies);
        foreach (copies[i]) if (copies[i].sector == sector) n++;
      end
    end
    return n;
  endfunction

  function int find_sector(bht_config c);
    for (int s = 2; s < NumSectors; s++) begin
      bit ok = 1;
      for (int l = 0; l < NumLinks; l++) if (link_stub(l, s, c) == null) ok = 0;
      if (ok) return s;
    end
    return -1;
  endfunction

  virtual task run();
  endtask
endclass

class bht_hough_fill_test extends bht_hough_test;
  function new(bht_env env);
    super.new(env, "hough_fill");
  endfunction

  // copies of a sector in the given slots of every link
  function bht_event burst(int sector, int first_slot, int last_slot, int extra, bht_config c);
    bht_event ev = env.gen.new_event();
    for (int l = 0; l < NumLinks; l++)
    for (int k = first_slot; k <= last_slot; k++) ev.slots[l][k] = link_stub(l, sector, c);
    for (int l = 0; l < NumLinks && extra > 0; l++, extra--)
    ev.slots[l][first_slot-1] = link_stub(l, sector, c);
    return ev;
  endfunction

  // five layers in one row-0 bin, the last of them the last copy of the window
  function bit row_zero_tail(bht_event ev, int sector, bht_config c);
    int columns[$];
    for (int col = 16; col < 32; col++) columns.push_back(col);
    columns.shuffle();
    foreach (columns[n]) begin
      bht_stub stubs[5];
      bht_stub last = null;
      int last_layer;
      bit ok = 1;
      for (int layer = NumLayers - 1; layer >= 0 && last == null; layer--) begin
        for (int attempt = 0; attempt < 8 && last == null; attempt++) begin
          bht_stub stub = env.gen.stub_for_bin(sector, 0, columns[n], layer, c, -1, 0);
          if (stub != null && stub.link % 2 == 1) begin
            last = stub;
            last_layer = layer;
          end
        end
      end
      if (last == null) continue;
      for (int i = 0, layer = 0; i < 4; layer++) begin
        if (layer >= NumLayers) begin
          ok = 0;
          break;
        end
        if (layer == last_layer) continue;
        stubs[i] = env.gen.stub_for_bin(sector, 0, columns[n], layer, c, -1, 0);
        if (stubs[i] != null) i++;
      end
      if (!ok) continue;

      // later odd links move to an earlier slot, so the tail copy is the last one
      for (int l = last.link + 2; l < NumLinks; l += 2) begin
        ev.slots[l][StubsPerFrame-5] = ev.slots[l][StubsPerFrame-1];
        ev.slots[l][StubsPerFrame-1] = null;
      end
      ev.slots[last.link][StubsPerFrame-1] = last;
      for (int i = 0; i < 4; i++) begin
        ev.slots[stubs[i].link][i] = stubs[i];
        ev.slots[2*i][StubsPerFrame-4] = null;
      end
      $display("hough_fill: row-0 track in column %0d, last copy on link %0d layer %0d",
               columns[n], last.link, last_layer);
      return 1;
    end
    return 0;
  endfunction

  task run();
    longint first;
    bht_event events[$];
    bht_config c = env.detector.cfg.copy();
    int sector;
    bit row_zero;

    // the stubs of the row-0 track lie anywhere in their bins, so with the estimator the residual
    // cut is opened and the fitted phi0 may stray by one row
    if (env.estimator_en) c.residual_cut = 4095;
    start(first, c);
    sector = find_sector(c);
    if (sector < 0) $fatal(1, "no sector reachable from every link");

    // 72 copies in the last 8 stub cycles, 72 in the first 8 of the next event
    events.push_back(burst(sector, 12, 15, 0, c));
    events.push_back(burst(sector, 0, 3, 0, c));
    events.push_back(env.gen.empty_event());
    // 73 copies, the last one truncated
    events.push_back(burst(sector, 12, 15, 1, c));
    events.push_back(env.gen.empty_event());
    // truncation mid-event
    events.push_back(burst(sector, 2, 9, 0, c));
    events.push_back(env.gen.physics_event(4, 0, 0, 20));
    // a full window whose last copy completes a row-0 track
    events.push_back(burst(sector, 12, 15, 0, c));
    row_zero = row_zero_tail(events[7], sector, c);
    foreach (events[i])
      $display(
          "hough_fill: event %0d sends %0d copies to sector %0d",
          i,
          copies_to(
              events[i], sector, c
          ),
          sector
      );
    send_all(first, events);
    fillers(first + PeriodCycles * events.size(), 12);
    env.wait_until(first + PeriodCycles * (events.size() - 1) + env.latency + 40);
    env.read_check(16'(AddrTruncCountBase + 4 * sector), 1 + (144 - 72), "truncation counter");

    foreach (events[i]) begin
      bht_out_event out = output_of(events[i].id);
      bit expected;
      if (out == null) begin
        env.fail($sformatf("no output for event index %0d", i));
        continue;
      end
      expected = (i == 3 || i == 5);
      if (out.truncated != (expected ? 8'(1 << sector) : 8'h0))
        env.fail($sformatf("event index %0d truncation flags %02h", i, out.truncated));
    end
    if (row_zero) begin
      bht_out_event out = output_of(events[7].id);
      bit seen = 0;
      if (out != null)
        foreach (out.tracks[i]) begin
          int row = floor_div(out.tracks[i].phi0 - c.phi_origin[sector%2], 256) + 16;
          bit near = row == 0 || (env.estimator_en && row >= -1 && row <= 1);
          if (out.tracks[i].sector == sector && near) seen = 1;
        end
      if (!seen) env.fail("the track voted by the last copies of the window into row 0 is missing");
    end else begin
      env.fail("no row-0 track could be placed on the last copies of the window");
    end
    env.drain();
  endtask
endclass

class bht_hough_peaks_test extends bht_hough_test;
  typedef struct {
    int row;
    int col;
  } cell_t;

  function new(bht_env env);
    super.new(env, "hough_peaks");
  endfunction

  // five layers into every bin of a shape
  function bht_event shape(int sector, cell_t cells[$], bht_config c);
    bht_event ev = env.gen.new_event();
    foreach (cells[b]) begin
      for (int layer = 1; layer < 6; layer++) begin
        bht_stub stub = env.gen.stub_for_bin(sector, cells[b].row, cells[b].col, layer, c);
        if (stub == null) $fatal(1, "no stub for bin %0d %0d", cells[b].row, cells[b].col);
        ev.link_stubs[stub.link].push_back(stub);
      end
    end
    ev.finalize();
    return ev;
  endfunction

  function void check_peaks(bht_event ev, int sector, cell_t peaks[$], string what, bht_config c);
    bht_out_event out = output_of(ev.id);
    int seen = 0;
    int placed = 0;
    if (out == null) begin
      env.fail($sformatf("%s: no output", what));
      return;
    end
    foreach (out.tracks[i]) begin
      int row = floor_div(out.tracks[i].phi0 - c.phi_origin[sector%2], 256) + 16;
      int col = floor_div(out.tracks[i].qpt + 256, 16);
      bit listed = 0;
      if (out.tracks[i].sector != sector) continue;
      seen++;
      foreach (peaks[p]) if (peaks[p].row == row && peaks[p].col == col) listed = 1;
      if (listed) placed++;
      if (!listed && !env.estimator_en)
        env.fail($sformatf("%s: unexpected peak at row %0d column %0d", what, row, col));
    end
    if (seen != peaks.size())
      env.fail($sformatf("%s: %0d peaks, expected %0d", what, seen, peaks.size()));
    else if (env.estimator_en)
      $display("hough_peaks: %s gives %0d tracks, one per specified peak, %0d fitted into the peak bin (not checked)",
               what, seen, placed);
    else $display("hough_peaks: %s gives %0d peaks as specified", what, seen);
  endfunction

  task run();
    longint first;
    bht_config c = env.detector.cfg.copy();
    bht_event events[$];
    cell_t shapes[$][$];
    cell_t peaks[$][$];
    string names[$];
    int sectors[$];
    bht_event ev, straddlers, many;
    bht_track_truth track;
    c.bend_tol = 15;
    env.gen.bend_noise = 0.0;

    // the stubs of a shape lie anywhere in their bins, so a fitted q/pt and phi0 can stray into
    // the next bin; with the estimator only one track per peak is checked, and the residual cut
    // is opened so that every candidate is fitted
    if (env.estimator_en) begin
      c.residual_cut = 4095;
      $display("hough_peaks: estimator build, peak positions are not read back from fitted tracks");
    end
    start(first, c);

    names.push_back("single bin");
    shapes.push_back('{'{10, 9}});
    peaks.push_back('{'{10, 9}});
    names.push_back("two bins in a row");
    shapes.push_back('{'{10, 9}, '{10, 10}});
    peaks.push_back('{'{10, 10}});
    names.push_back("two bins in a column");
    shapes.push_back('{'{10, 9}, '{11, 9}});
    peaks.push_back('{'{10, 9}});
    names.push_back("two bins on a diagonal");
    shapes.push_back('{'{10, 9}, '{11, 8}});
    peaks.push_back('{'{10, 9}});
    names.push_back("2 x 2 square");
    shapes.push_back('{'{10, 9}, '{10, 10}, '{11, 9}, '{11, 10}});
    peaks.push_back('{'{10, 10}});
    names.push_back("falling staircase");
    shapes.push_back('{'{10, 4}, '{10, 5}, '{9, 6}, '{9, 7}});
    peaks.push_back('{'{9, 7}});
    names.push_back("crossing plateau");
    shapes.push_back('{'{10, 10}, '{10, 12}, '{11, 11}});
    peaks.push_back('{'{10, 12}, '{10, 10}});
    foreach (shapes[i]) begin
      sectors.push_back(2 + 2 * (i % 2));
      events.push_back(shape(sectors[i], shapes[i], c));
    end

    // peaks in consecutive events of one sector
    for (int i = 0; i < 4; i++) begin
      names.push_back($sformatf("consecutive event %0d", i));
      shapes.push_back('{'{6 + 3 * i, 20 - 2 * i}});
      peaks.push_back('{'{6 + 3 * i, 20 - 2 * i}});
      sectors.push_back(4);
      events.push_back(shape(4, shapes[$], c));
    end
    send_all(first, events);

    // boundary straddlers and many equal tracks, one owner each
    env.gen.layer_efficiency = 1.0;
    ev = env.gen.new_event();
    track = env.gen.draw_track(0.0, 0);
    track.tanl = 0.01;
    track.eta = 0.01;
    track.qpt_value = 1.0;
    track.phi0 = 3000;
    env.gen.add_track(ev, track);
    track = env.gen.draw_track(0.0, 0);
    track.tanl = -0.6;
    track.eta = -0.57;
    track.qpt_value = 1.0;
    track.phi0 = 8192 + 60;
    env.gen.add_track(ev, track);
    ev.finalize();
    env.send(first + PeriodCycles * events.size(), ev);
    straddlers = ev;
    many = env.gen.physics_event(24, 0, 0, 0);
    env.send(first + PeriodCycles * (events.size() + 1), many);
    env.drain();

    foreach (shapes[i]) check_peaks(events[i], sectors[i], peaks[i], names[i], c);
    begin
      bht_out_event out = output_of(many.id);
      int found, considered;
      found = match_tracks(many, out, 1, considered);
      $display(
          "hough_peaks: %0d of %0d tracks found in the event with many tracks, %0d output tracks",
          found, considered, out == null ? 0 : out.tracks.size());
      out = output_of(straddlers.id);
      foreach (straddlers.tracks[t]) $display("straddler: %s", straddlers.tracks[t].describe());
      if (out != null)
        foreach (out.tracks[i]) $display("straddler output: %s", out.tracks[i].describe());
      if (out == null || out.tracks.size() != 2)
        env.fail($sformatf(
                 "boundary straddlers: %0d tracks, expected one per straddler",
                 out == null ? 0 : out.tracks.size()
                 ));
    end
  endtask
endclass
