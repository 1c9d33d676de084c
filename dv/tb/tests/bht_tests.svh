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
  function new(bht_env env);
    super.new(env, "efficiency");
  endfunction

  task run();
    longint   first;
    bht_event events[$];
    int found, considered;
    real value;
    start(first);
    for (int i = 0; i < 100; i++) events.push_back(env.gen.physics_event(6, 0, 0, 200));
    send_all(first, events);
    env.drain();
    check_clean(events);
    value = efficiency(events, 1, found, considered);
    $display(
        "efficiency: %0.1f%% (%0d of %0d tracks with 5 or more layers, 200 noise stubs), target 95%%",
        value, found, considered);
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
      if (out.vertex_tagged && distance <= 2) good++;
      else
        $display("miss: event %0d vertex bin %0d, truth %0d", events[i].id, out.vertex_bin, truth);
    end
    $display("vertex: bin within 2 of truth in %0d of %0d events, target 95%%", good, total);
    if (good < 0.95 * total || total == 0) env.fail("vertex target missed");
  endtask
endclass
