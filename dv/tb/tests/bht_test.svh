virtual class bht_test;
  bht_env env;
  string  name;

  function new(bht_env env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  pure virtual task run();

  // reset, table and configuration, then a lock event; returns the first period start
  task start(output longint first, input bht_config c = null);
    longint lock;
    env.bring_up(c);
    lock  = env.lock_at(env.next_start());
    first = lock + PeriodCycles;
  endtask

  // empty events that keep every link in step
  function void fillers(longint first, int count);
    for (int i = 0; i < count; i++) env.send(first + PeriodCycles * i, env.gen.empty_event(), 0);
  endfunction

  function void send_all(longint first, bht_event events[$]);
    foreach (events[i]) env.send(first + PeriodCycles * i, events[i]);
  endfunction

  // output event of an id, null when none left the block
  function bht_out_event output_of(bit [15:0] id);
    foreach (env.monitor.events[i])
    if (env.monitor.events[i].id == id) return env.monitor.events[i];
    return null;
  endfunction

  function void expect_events(bht_event events[$]);
    foreach (events[i]) begin
      if (output_of(events[i].id) == null)
        env.fail($sformatf("no output frames for event %0d", events[i].id));
    end
  endfunction

  // truth tracks matched to output tracks by q/pt and phi0
  function int match_tracks(bht_event ev, bht_out_event out, bit print_misses, ref int considered);
    int found = 0;
    foreach (ev.tracks[t]) begin
      bht_track_truth track = ev.tracks[t];
      if (track.layer_count() < 5) continue;
      considered++;
      track.found = 0;
      if (out != null) begin
        foreach (out.tracks[i]) begin
          real dq = real'(out.tracks[i].qpt) - 8.0 * track.qpt_value;
          real dphi = real'(out.tracks[i].phi0) - track.phi0;
          if (dq < 0) dq = -dq;
          if (dphi < 0) dphi = -dphi;
          if (dq <= 24.0 && dphi <= 384.0) track.found = 1;
        end
      end
      if (track.found) found++;
      else if (print_misses) $display("miss: event %0d %s", ev.id, track.describe());
    end
    return found;
  endfunction
endclass

class bht_smoke_test extends bht_test;
  function new(bht_env env);
    super.new(env, "smoke");
  endfunction

  task run();
    longint first;
    bht_event events[$];
    bit [31:0] data;
    int found, considered;
    start(first);

    env.read_check(AddrId, IdValue, "ID");
    env.read_check(AddrBuild, {
                   16'(env.latency), 8'(SkewBudget), 6'd0, env.vertex_en, env.estimator_en},
                   "BUILD");
    for (int i = 0; i < 10; i++) events.push_back(env.gen.physics_event(3, 0, 0, 4));
    send_all(first, events);
    env.drain();

    expect_events(events);
    foreach (events[i]) found += match_tracks(events[i], output_of(events[i].id), 1, considered);
    $display("smoke: %0d of %0d tracks with 5 or more layers found", found, considered);
    env.read(AddrStatus, data);
    if (!data[0]) env.fail("STATUS.LOCKED low after the events");
  endtask
endclass
