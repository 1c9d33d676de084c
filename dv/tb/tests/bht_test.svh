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

  // generated track that holds most stubs of a fitted track, -1 when noise stubs outnumber it
  static function int track_origin(bht_event ev, bht_model_track_t track);
    int votes[int];
    int best = -1;
    for (int l = 0; l < NumLayers; l++) begin
      bht_stub stub;
      int origin;
      if (!track.mask[l]) continue;
      stub = ev.slots[int'(track.stub_id[l][8:4])][int'(track.stub_id[l][3:0])];
      origin = stub == null ? -1 : stub.track;
      votes[origin] = votes.exists(origin) ? votes[origin] + 1 : 1;
    end
    foreach (votes[origin])
      if (origin >= 0 && (best < 0 || votes[origin] > votes[best])) best = origin;
    if (best >= 0 && votes.exists(-1) && votes[-1] > votes[best]) best = -1;
    return best;
  endfunction

  // pairs of fitted tracks in eta sectors at most one apart, by the layers that hold the same
  // stub in both and the smaller layer count, for true duplicates and for distinct tracks
  function void shared_stub_report(bht_event events[$]);
    int table_of[2][NumLayers+1][NumLayers+1];
    string kind[2] = '{"duplicate", "distinct"};
    foreach (table_of[k, n, m]) table_of[k][n][m] = 0;
    foreach (events[e]) begin
      bht_model_event model_event = env.model.event_of(events[e].id);
      int origin[$];
      if (model_event == null) continue;
      foreach (model_event.fitted[i]) origin.push_back(track_origin(events[e], model_event.fitted[i]));
      foreach (model_event.fitted[i]) begin
        for (int j = i + 1; j < model_event.fitted.size(); j++) begin
          bht_model_track_t a = model_event.fitted[i];
          bht_model_track_t b = model_event.fitted[j];
          int shared = 0;
          int smaller = popcount(a.mask) < popcount(b.mask) ? popcount(a.mask) : popcount(b.mask);
          if (a.sector / 2 - b.sector / 2 > 1 || b.sector / 2 - a.sector / 2 > 1) continue;
          for (int l = 0; l < NumLayers; l++)
            if (a.mask[l] && b.mask[l] && a.stub_id[l] == b.stub_id[l]) shared++;
          table_of[origin[i] >= 0 && origin[i] == origin[j] ? 0 : 1][smaller][shared]++;
          if ((origin[i] >= 0 && origin[i] == origin[j]) ? shared < 3 : shared >= 2)
            $display("shared stubs: event %0d, tracks %0d and %0d, sectors %0d and %0d, masks %07b and %07b, quality %0d and %0d, %0d shared, guard band %0d and %0d",
                     events[e].id, origin[i], origin[j], a.sector, b.sector, a.mask, b.mask,
                     a.quality, b.quality, shared,
                     bht_model_engine::in_guard(model_event.cfg, a),
                     bht_model_engine::in_guard(model_event.cfg, b));
        end
      end
    end
    foreach (table_of[k, n]) begin
      string line = "";
      int total = 0;
      foreach (table_of[k][n][m]) begin
        line = {line, $sformatf(" %0d", table_of[k][n][m])};
        total += table_of[k][n][m];
      end
      if (total > 0) $display("shared stubs: %s, smaller track %0d layers:%s", kind[k], n, line);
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

    env.read_check(AddrId, SpecIdValue, "ID");
    env.read_check(AddrBuild, {
                   16'(env.latency), 8'(Skew), 6'd0, env.vertex_en, env.estimator_en},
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
