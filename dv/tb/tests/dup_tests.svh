// verilator lint_off DECLFILENAME
// one generated track per event near the sector boundaries, counted against the generator's truth
virtual class bht_dup_test extends bht_test;
  bht_config c;
  bht_event events[$];
  string labels[$];
  int truncate_sector[$];
  int overflow_sector[$];
  int expected_tracks[$];
  int expected_truncated[NumSectors];
  int expected_overflows[NumSectors];
  real boundary_tanl[NumEtaSectors];
  real center_tanl[NumEtaSectors] = '{-1.5, -0.5, 0.5, 1.5};
  string miss_list[$];
  int checked;
  int found;
  int other_tracks;
  bit fail_on_other = 1'b1;

  function new(bht_env env, string name);
    super.new(env, name);
  endfunction

  // phi origins whose row grids are not aligned
  function bht_config sweep_config();
    bht_config value = env.detector.cfg.copy();
    do begin
      value.phi_origin[0] = 4096 + urange(450, 700);
      value.phi_origin[1] = 12288 - urange(450, 700);
    end while ((value.phi_origin[1] - value.phi_origin[0]) % 256 == 0);
    return value;
  endfunction

  function void setup(bht_config value);
    c = value;
    for (int e = 1; e < NumEtaSectors; e++) boundary_tanl[e] = real'(c.eta_boundary[e]) / 512.0;
    env.model.keep_history = 1;
    env.gen.layer_efficiency = 1.0;
  endfunction

  // phi0 range that both phi sectors can bin, a row inside the overlap
  function real overlap_low();
    return real'(c.phi_origin[1] - 4096 + 256);
  endfunction

  function real overlap_high();
    return real'(c.phi_origin[0] + 4096 - 256);
  endfunction

  function bht_event track_event(real phi0, real tanl, real z0, real qpt_value);
    bht_event ev = env.gen.new_event();
    env.gen.add_track(ev, env.gen.track_at(phi0, tanl, z0, qpt_value), 1.0);
    ev.finalize();
    return ev;
  endfunction

  function void add(string label, bht_event ev);
    events.push_back(ev);
    labels.push_back(label);
    truncate_sector.push_back(-1);
    overflow_sector.push_back(-1);
    expected_tracks.push_back(1);
  endfunction

  // phi0 across the phi boundary in every eta sector
  function void phi_sweep(int count, real low, real high, real qpt_max, real z0_max);
    for (int e = 0; e < NumEtaSectors; e++) begin
      for (int i = 0; i < count; i++) begin
        real phi0 = low + (high - low) * (real'(i) + uniform(0.0, 1.0)) / count;
        add($sformatf("phi boundary, eta sector %0d", e), track_event(
            phi0, center_tanl[e] + uniform(-0.2, 0.2), uniform(-z0_max, z0_max), uniform(
            -qpt_max, qpt_max)));
      end
    end
  endfunction

  // tan lambda across each eta boundary, in both phi sectors
  function void eta_sweep(int count, real half_range, real qpt_max, real z0_max,
                          real phi_center[NumPhiSectors] = '{4096.0, 12288.0},
                          real phi_spread = 1000.0);
    for (int e = 1; e < NumEtaSectors; e++) begin
      for (int p = 0; p < NumPhiSectors; p++) begin
        for (int i = 0; i < count; i++) begin
          real tanl = boundary_tanl[e] - half_range + 2.0 * half_range * (real'(i) + uniform(
              0.0, 1.0)) / count;
          add($sformatf("eta boundary %0d, phi sector %0d", e, p), track_event(
              phi_center[p] + uniform(-phi_spread, phi_spread), tanl, uniform(-z0_max, z0_max),
              uniform(-qpt_max, qpt_max)));
        end
      end
    end
  endfunction

  // phi0 and tan lambda together, where four sectors meet
  function void corner_sweep(int count, real low, real high, real half_range, real qpt_max,
                             real z0_max);
    for (int e = 1; e < NumEtaSectors; e++) begin
      for (int i = 0; i < count; i++) begin
        add($sformatf("corner at eta boundary %0d", e), track_event(
            uniform(low, high), boundary_tanl[e] + uniform(-half_range, half_range), uniform(
            -z0_max, z0_max), uniform(-qpt_max, qpt_max)));
      end
    end
  endfunction

  // copies of the track's stubs per sector, in intake order
  function void track_copies(bht_event ev, ref int count[NumSectors]);
    foreach (count[s]) count[s] = 0;
    for (int u = 0; u < StubCycles; u++) begin
      for (int p = 0; p < NumPairs; p++) begin
        bht_stub stub = ev.slots[2*p+u%2][u/2];
        bht_copy list[$];
        if (stub == null || stub.track < 0) continue;
        env.detector.copies(stub, c, list);
        foreach (list[i]) count[list[i].sector]++;
      end
    end
  endfunction

  function bit bins_phi0(int sector, real phi0);
    int origin = c.phi_origin[sector%2];
    return phi0 >= origin - 4096 + 128 && phi0 < origin + 4096 - 128;
  endfunction

  // sectors that get enough of the track to find it
  function void finding_sectors(bht_event ev, ref int sectors[$]);
    int count[NumSectors];
    track_copies(ev, count);
    sectors.delete();
    foreach (count[s])
    if (count[s] >= c.peak_threshold && bins_phi0(s, ev.tracks[0].phi0)) sectors.push_back(s);
  endfunction

  static function real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function bit truth_matches(bht_track_truth track, bht_out_track out);
    return magnitude(real'(out.qpt) - 8.0 * track.qpt_value) <= 24.0 &&
        magnitude(real'(out.phi0) - track.phi0) <= 384.0;
  endfunction

  // the model's fitted tracks of an event and their fates
  function string model_fates(bit [15:0] id);
    bht_model_event ev = env.model.event_of(id);
    string text = "";
    if (ev == null) return "no model event";
    foreach (ev.fitted[i]) begin
      text = {
        text,
        $sformatf(
            "%s[sector %0d cand %0d phi0 %0d tanl %0d mask %07b %s]",
            i > 0 ? " " : "",
            ev.fitted[i].sector,
            ev.fitted[i].cand,
            ev.fitted[i].phi0,
            ev.fitted[i].tanl,
            ev.fitted[i].mask,
            ev.fate[i].name()
        )
      };
    end
    if (ev.fitted.size() == 0) text = "no fitted track";
    return $sformatf("%s, %0d fit rejects", text, ev.increment[107]);
  endfunction

  function void check_events();
    foreach (events[i]) begin
      bht_event ev = events[i];
      bht_track_truth track = ev.tracks[0];
      bht_out_event out = output_of(ev.id);
      int matched = 0;
      int others = 0;
      bit good;
      string seen = "";
      if (track.layer_count() < 5) continue;
      checked++;
      if (out == null) begin
        env.fail($sformatf("no output for event %0d", ev.id));
        continue;
      end
      foreach (out.tracks[t]) begin
        if (truth_matches(track, out.tracks[t])) matched++;
        else others++;
        seen = {seen, $sformatf("; %s", out.tracks[t].describe())};
      end
      other_tracks += others;
      if (out.truncated != (truncate_sector[i] < 0 ? 8'h00 : 8'(1 << truncate_sector[i])))
        env.fail($sformatf(
                 "event %0d truncation flags %02h, sector %0d truncated",
                 ev.id,
                 out.truncated,
                 truncate_sector[i]
                 ));
      if (out.overflow != (overflow_sector[i] < 0 ? 8'h00 : 8'(1 << overflow_sector[i])))
        env.fail($sformatf(
                 "event %0d overflow flags %02h, sector %0d overfilled",
                 ev.id,
                 out.overflow,
                 overflow_sector[i]
                 ));
      good = matched == expected_tracks[i] && (others == 0 || !fail_on_other);
      if (good) found++;
      else
        miss_list.push_back($sformatf(
                            "%s, event %0d, %s: expected %0d track, %0d matched and %0d others left%s; model: %s",
                            labels[i],
                            ev.id,
                            track.describe(),
                            expected_tracks[i],
                            matched,
                            others,
                            seen,
                            model_fates(
                                ev.id
                            )
                            ));
    end
  endfunction

  // send, wait for the last event and compare with the truth
  task run_events(longint first);
    send_all(first, events);
    env.drain();
    if ($test$plusargs("SHARED_STUBS")) shared_stub_report(events);
    check_events();
    foreach (miss_list[i]) $display("miss: %s", miss_list[i]);
    $display("%s: %0d of %0d tracks left as expected, %0d other tracks, %0d misses", name, found,
             checked, other_tracks, miss_list.size());
    if (checked == 0) env.fail("no track with 5 or more layers in the sweep");
    if (miss_list.size() > 0)
      env.fail($sformatf("%0d of %0d tracks did not leave as expected", miss_list.size(), checked));
  endtask

  // counters of every sector against the test's own count
  task check_sector_counters();
    for (int s = 0; s < NumSectors; s++) begin
      env.read_check(16'(AddrTruncCountBase + 4 * s), expected_truncated[s], $sformatf(
                     "truncation counter of sector %0d", s));
      env.read_check(16'(AddrOverflowCountBase + 4 * s), expected_overflows[s], $sformatf(
                     "overflow counter of sector %0d", s));
    end
  endtask

  virtual task run();
  endtask
endclass

// a straddling track must leave exactly once, whichever sectors find it
class bht_dup_sweep_test extends bht_dup_test;
  function new(bht_env env);
    super.new(env, "dup_sweep");
  endfunction

  task run();
    longint first;
    setup(sweep_config());
    start(first, c);
    $display("dup_sweep: phi origins %0d and %0d, %0d rows and %0d units apart", c.phi_origin[0],
             c.phi_origin[1], (c.phi_origin[1] - c.phi_origin[0]) / 256,
             (c.phi_origin[1] - c.phi_origin[0]) % 256);
    phi_sweep(24, 8192.0 - 600.0, 8192.0 + 600.0, 31.0, 40.0);
    eta_sweep(24, 0.35, 31.0, 40.0);
    corner_sweep(24, 8192.0 - 400.0, 8192.0 + 400.0, 0.3, 31.0, 40.0);
    run_events(first);
  endtask
endclass

// copies past the 72nd of a sector are truncated in intake order, so the truncated sector
// finds the track from the copies it accepted or not at all, while the other sector finds it
// from all of them. The track must then leave from one sector only.
class bht_dup_truncated_test extends bht_dup_test;
  localparam int NoiseSlots = StubsPerFrame - 3;

  function new(bht_env env);
    super.new(env, "dup_truncated");
  endfunction

  // track stubs to the last slots, then noise copies of one sector ahead of them
  function bit truncate(int index, int target, int admitted);
    bht_event ev = events[index];
    int count[NumSectors];
    int offered;
    int noise;
    int tries;
    for (int l = 0; l < NumLinks; l++) begin
      bht_stub stubs[$];
      for (int k = 0; k < StubsPerFrame; k++) begin
        if (ev.slots[l][k] != null) stubs.push_back(ev.slots[l][k]);
        ev.slots[l][k] = null;
      end
      foreach (stubs[i]) ev.slots[l][StubsPerFrame-stubs.size()+i] = stubs[i];
    end
    track_copies(ev, count);
    if (admitted > count[target]) admitted = count[target];
    noise = SpecSectorCap - admitted;
    tries = 0;
    while (noise > 0 && tries < 100000) begin
      int link = $urandom % NumLinks;
      bit [SlotIndexWidth-1:0] slot = SlotIndexWidth'($urandom % NoiseSlots);
      bht_stub stub;
      bht_copy list[$];
      tries++;
      if (ev.slots[link][slot] != null) continue;
      stub = env.detector.noise_stub(link);
      env.detector.copies(stub, c, list);
      if (list.size() != 1 || list[0].sector != target) continue;
      ev.slots[link][slot] = stub;
      noise--;
    end
    if (noise > 0) return 0;

    // copies offered to the sector, noise and track
    offered = 0;
    foreach (ev.slots[l, k]) begin
      bht_copy list[$];
      if (ev.slots[l][k] == null) continue;
      env.detector.copies(ev.slots[l][k], c, list);
      foreach (list[i]) if (list[i].sector == target) offered++;
    end
    truncate_sector[index] = target;
    expected_truncated[target] += offered - SpecSectorCap;
    labels[index] = $sformatf(
        "%s, sector %0d truncated after %0d of %0d track copies",
        labels[index],
        target,
        admitted,
        count[target]
    );
    return 1;
  endfunction

  task run();
    longint first;
    int admitted[3] = '{0, 3, 5};
    setup(sweep_config());
    fail_on_other = 0;
    start(first, c);
    phi_sweep(12, overlap_low(), overlap_high(), 16.0, 20.0);
    eta_sweep(12, 0.15, 16.0, 20.0);
    corner_sweep(12, overlap_low(), overlap_high(), 0.15, 16.0, 20.0);
    foreach (events[i]) begin
      int sectors[$];
      finding_sectors(events[i], sectors);
      if (sectors.size() < 2) begin
        $display("dup_truncated: %s, event %0d reaches %0d sectors, sent untruncated", labels[i],
                 events[i].id, sectors.size());
        continue;
      end
      if (!truncate(i, sectors[i%sectors.size()], admitted[i%3]))
        env.fail($sformatf("no noise found to truncate event %0d", events[i].id));
    end
    run_events(first);
    check_sector_counters();
  endtask
endclass

// only the first 16 peaks of a sector in comparator order become candidates, so a track
// behind 16 others is found by its other sector alone and one in front by both. The track
// must then leave from one sector only.
class bht_dup_overflow_test extends bht_dup_test;
  localparam int Sites = NumCands + 4;
  localparam int SiteLayers = 3;

  function new(bht_env env);
    super.new(env, "dup_overflow");
  endfunction

  // three-layer peaks in rows before the track's (phi sector 0) or after it (phi sector 1)
  function bit overfill(int index, int target);
    bht_event ev = events[index];
    int track_row = int'($floor((ev.tracks[0].phi0 - c.phi_origin[target%2]) / 256.0)) + 16;
    bit ahead = target % 2 == 0;
    int rows[$];
    int cols[$];
    int placed = 0;
    for (int row = 0; row < NumRows; row += 4) begin
      if (ahead ? row > track_row - 3 : row < track_row + 3) continue;
      for (int col = 1; col < NumCols; col += 4) begin
        rows.push_back(row);
        cols.push_back(col);
      end
    end
    for (int n = rows.size(); n > 1; n--) begin
      int pick = $urandom % n;
      int row = rows[pick];
      int col = cols[pick];
      rows[pick] = rows[n-1];
      cols[pick] = cols[n-1];
      rows[n-1] = row;
      cols[n-1] = col;
    end
    foreach (rows[i]) begin
      bht_stub stubs[SiteLayers];
      int layers[NumLayers] = '{0, 1, 2, 3, 4, 5, 6};
      int used[NumLinks];
      bit ok = 1;
      if (placed == Sites) break;
      layers.shuffle();
      foreach (used[l]) used[l] = ev.link_stubs[l].size();
      for (int n = 0; n < SiteLayers && ok; n++) begin
        stubs[n] = env.gen.stub_for_bin(target, rows[i], cols[i], layers[n], c);
        if (stubs[n] == null || used[stubs[n].link] >= StubsPerFrame) ok = 0;
        else used[stubs[n].link]++;
      end
      if (!ok) continue;
      foreach (stubs[n]) ev.link_stubs[stubs[n].link].push_back(stubs[n]);
      placed++;
    end
    if (placed <= NumCands) return 0;
    ev.finalize();
    overflow_sector[index] = target;
    expected_overflows[target]++;
    labels[index] = $sformatf(
        "%s, sector %0d overfilled %s the track's row %0d",
        labels[index],
        target,
        ahead ? "before" : "after",
        track_row
    );
    return 1;
  endfunction

  task run();
    longint first;
    bht_config value = sweep_config();
    value.peak_threshold = SiteLayers;
    value.min_layers = SiteLayers;
    setup(value);
    fail_on_other = 0;
    start(first, c);
    phi_sweep(10, overlap_low(), overlap_high(), 16.0, 20.0);

    // tracks at row 20 of phi sector 0 and row 11 of phi sector 1 leave room on the far side
    eta_sweep(8, 0.15, 16.0, 20.0, '{c.phi_origin[0] - 4096 + 256 * 20 + 128,
                                     c.phi_origin[1] - 4096 + 256 * 11 + 128}, 100.0);
    foreach (events[i]) begin
      int sectors[$];
      bit done = 0;
      finding_sectors(events[i], sectors);
      if (sectors.size() < 2) begin
        $display("dup_overflow: %s, event %0d reaches %0d sectors, sent without overflow",
                 labels[i], events[i].id, sectors.size());
        continue;
      end
      for (int n = 0; n < sectors.size() && !done; n++)
      done = overfill(i, sectors[(i/2+n)%sectors.size()]);
      if (!done)
        env.fail($sformatf("no peaks found to overfill a sector in event %0d", events[i].id));
    end
    run_events(first);
    check_sector_counters();
  endtask
endclass

// duplicate removals and ownership drops read back against the model
class bht_dup_counter_test extends bht_dup_test;
  function new(bht_env env);
    super.new(env, "dup_counter");
  endfunction

  // read a counter that the model predicts exactly
  task read_predicted(bit [15:0] addr, string what, output bit [31:0] value);
    bht_apb_item item = new();
    item.write = 0;
    item.addr  = addr;
    env.apb_do(item);
    value = item.rdata;
    if (!item.exact) env.fail($sformatf("%s (%h) read before the model settled", what, addr));
    $display("dup_counter: %s %0d, model %0d", what, item.rdata, item.expected_rdata);
  endtask

  // links masked so that no event in flight can count
  task settle();
    bht_config quiet = c.copy();
    quiet.link_enable = '0;
    env.drain();
    env.commit(quiet);
    env.wait_cycles(env.latency + 4 * PeriodCycles);
  endtask

  function void add_events(int count);
    events.delete();
    labels.delete();
    truncate_sector.delete();
    overflow_sector.delete();
    expected_tracks.delete();
    phi_sweep(count, overlap_low(), overlap_high(), 16.0, 20.0);

    // eta sector 2 gets every layer and fits 1.45, outside its guard band below 1.25, while
    // eta sector 3 gets layers 3 to 6 only, below the peak threshold
    for (int i = 0; i < count; i++) begin
      add("outside the guard band", track_event(
          4096.0 + uniform(-500.0, 500.0), 1.45, -650.0, uniform(-8.0, 8.0)));
      expected_tracks[$] = 0;
    end
  endfunction

  task run();
    longint first;
    longint second;
    bit [31:0] removals;
    bit [31:0] drops;
    setup(sweep_config());
    start(first, c);
    add_events(4);
    run_events(first);
    settle();
    read_predicted(AddrDupDropCount, "duplicate removals", removals);
    read_predicted(AddrOwnerDropCount, "ownership drops", drops);
    if (removals == 0 || drops == 0)
      env.fail($sformatf(
               "the events gave %0d duplicate removals and %0d ownership drops, both expected",
               removals,
               drops
               ));

    env.write(AddrCtrl, 32'h4);
    read_predicted(AddrDupDropCount, "duplicate removals after a clear", removals);
    read_predicted(AddrOwnerDropCount, "ownership drops after a clear", drops);
    if (removals != 0 || drops != 0) env.fail("counters not cleared by CTRL.CLEAR_COUNTERS");

    // a second round counts from zero, with event ids clear of the quiet periods' ids
    env.commit(c);
    env.gen.next_id += 16'd1000;
    second = first + longint'(PeriodCycles) * ((env.cycle + 60 - first) / longint'(PeriodCycles) + 1);
    miss_list.delete();
    add_events(2);
    run_events(second);
    settle();
    read_predicted(AddrDupDropCount, "duplicate removals of the second round", removals);
    read_predicted(AddrOwnerDropCount, "ownership drops of the second round", drops);
  endtask
endclass
// two generated tracks from one vertex that cross between layers l and l + 1, where the second
// has no stub of its own in those two layers and picks up the first track's stubs there; both
// are separate tracks and must leave
class bht_dup_shared_test extends bht_physics_test;
  localparam int Layouts = 6;
  localparam int Tries = 10000;
  bht_model_lut lut;
  bht_model_cfg model_cfg;
  bht_model_engine engine;

  function new(bht_env env);
    super.new(env, "dup_shared_stubs");
  endfunction

  // the model's arithmetic on one event alone, every link good
  function bht_model_event trial(bht_event ev);
    bht_model_event result = new(0, model_cfg, 1'b1);
    result.event_id = ev.id;
    for (int link = 0; link < NumLinks; link++) begin
      result.start_frame(link, {4'hA, 7'd0, 5'(link), 32'd0, ev.id});
      for (int k = 0; k < StubsPerFrame; k++) result.slot[link][k] = ev.slot_word(link, k);
      result.trailer_seen[link] = 1'b1;
      result.trailer_crc[link]  = result.frame_crc(link);
    end
    engine.run(result, lut);
    return result;
  endfunction

  // first track through every layer, second through its own five and the crossing
  function bht_event layout(int shared_layer);
    bht_event ev = new();
    bht_track_truth tracks[2];
    real k_field = real'(env.active.k);
    real cross_radius = real'(SpecLayerRadius[shared_layer] + SpecLayerRadius[shared_layer+1]) / 2.0;
    real tanl = (urange(0, 1) == 1 ? 0.5 : -0.5) + uniform(-0.15, 0.15);
    real z0 = uniform(-40.0, 40.0);
    real qpt = uniform(-24.0, 24.0);
    real step = uniform(1.5, 6.0) * (urange(0, 1) == 1 ? 1.0 : -1.0);
    real phi0 = (urange(0, 1) == 1 ? 12288.0 : 4096.0) + uniform(-1200.0, 1200.0);
    tracks[0] = env.gen.track_at(phi0, tanl, z0, qpt);
    tracks[1] = env.gen.track_at(phi0 - k_field * cross_radius * step / 65536.0, tanl, z0,
                                 qpt + step);
    foreach (tracks[t]) begin
      tracks[t].index = t;
      ev.tracks.push_back(tracks[t]);
      for (int l = 0; l < NumLayers; l++) begin
        bht_stub stub;
        if (t == 1 && (l == shared_layer || l == shared_layer + 1)) continue;
        stub = env.detector.make_stub(l, tracks[t].phi0, tracks[t].qpt_value, z0, tanl,
                                      env.gen.bend_noise);
        if (stub == null) return null;
        stub.track = t;
        ev.link_stubs[stub.link].push_back(stub);
      end
    end
    env.gen.shuffle_links(ev);
    ev.finalize();
    return ev;
  endfunction

  static function int shared_count(bht_model_track_t a, bht_model_track_t b);
    int shared = 0;
    for (int l = 0; l < NumLayers; l++)
      if (a.mask[l] && b.mask[l] && a.stub_id[l] == b.stub_id[l]) shared++;
    return shared;
  endfunction

  // both fitted once, each near its own truth track, and sharing the first track's stubs in
  // exactly the two crossing layers; an empty string when all of that holds
  function string judge(bht_event ev, bht_model_event result, int shared_layer);
    bht_model_track_t a, b;
    if (result.fitted.size() != 2) return $sformatf("%0d fitted tracks", result.fitted.size());
    a = result.fitted[0];
    b = result.fitted[1];
    if (track_origin(ev, a) == track_origin(ev, b) || track_origin(ev, a) < 0 ||
        track_origin(ev, b) < 0)
      return "fitted tracks not from the two generated tracks";
    if (shared_count(a, b) != 2) return $sformatf("%0d shared stubs", shared_count(a, b));
    for (int l = shared_layer; l <= shared_layer + 1; l++) begin
      bht_stub stub;
      if (!a.mask[l] || !b.mask[l] || a.stub_id[l] != b.stub_id[l])
        return $sformatf("layer %0d not shared", l);
      stub = ev.slots[int'(a.stub_id[l][8:4])][int'(a.stub_id[l][3:0])];
      if (stub == null || stub.track != 0) return $sformatf("shared stub of layer %0d", l);
    end
    foreach (ev.tracks[t]) begin
      int near = 0;
      foreach (result.fitted[i]) begin
        real dq = real'(result.fitted[i].qpt) - 8.0 * ev.tracks[t].qpt_value;
        real dphi = real'(result.fitted[i].phi0) - ev.tracks[t].phi0;
        if (dq <= 24.0 && dq >= -24.0 && dphi <= 384.0 && dphi >= -384.0) near++;
      end
      if (near != 1) return $sformatf("%0d fitted tracks near track %0d", near, t);
    end
    return "";
  endfunction

  task run();
    longint first;
    bht_event events[$];
    int layers[$];
    int tries = 0;
    int failures = 0;
    int rejected[string];
    bit [31:0] words[16];
    start(first);
    env.model.keep_history = 1;
    foreach (words[i]) words[i] = env.active.word(i);
    model_cfg = new(words);
    lut = new();
    foreach (lut.entry[p, e]) lut.entry[p][e] = env.detector.table_entry(p, e);
    engine = new(env.estimator_en, env.vertex_en);

    // layouts drawn until the model finds them as wanted, then numbered in sending order
    while (events.size() < Layouts && tries < Tries) begin
      int shared_layer = urange(0, NumLayers - 2);
      bht_event ev = layout(shared_layer);
      string verdict;
      tries++;
      verdict = ev == null ? "a crossing outside every module" : judge(ev, trial(ev), shared_layer);
      if (verdict != "") begin
        rejected[verdict] = rejected.exists(verdict) ? rejected[verdict] + 1 : 1;
        continue;
      end
      ev.id = env.gen.next_id++;
      events.push_back(ev);
      layers.push_back(shared_layer);
    end
    $display("dup_shared_stubs: %0d layouts in %0d tries", events.size(), tries);
    if (events.size() < Layouts) begin
      foreach (rejected[verdict]) $display("dup_shared_stubs: %0d tries with %s", rejected[verdict], verdict);
      env.fail($sformatf("%0d of %0d layouts found in %0d tries", events.size(), Layouts, tries));
    end
    send_all(first, events);
    env.drain();
    check_clean(events);

    // the design's tracks against the truth, the model's fitted tracks against the layout
    foreach (events[i]) begin
      bht_out_event out = output_of(events[i].id);
      bht_model_event result = env.model.event_of(events[i].id);
      string verdict;
      int matched[2] = '{0, 0};
      if (out == null || result == null) continue;
      foreach (out.tracks[n]) begin
        bit near = 0;
        foreach (events[i].tracks[t]) begin
          real dq = real'(out.tracks[n].qpt) - 8.0 * events[i].tracks[t].qpt_value;
          real dphi = real'(out.tracks[n].phi0) - events[i].tracks[t].phi0;
          if (dq <= 24.0 && dq >= -24.0 && dphi <= 384.0 && dphi >= -384.0) begin
            matched[t]++;
            near = 1;
          end
        end
        if (!near) failures++;
      end
      verdict = judge(events[i], result, layers[i]);
      if (verdict == "" && (result.fate[0] != BhtModelKept || result.fate[1] != BhtModelKept))
        verdict = $sformatf("fates %s and %s", result.fate[0].name(), result.fate[1].name());
      if (matched[0] != 1 || matched[1] != 1 || out.tracks.size() != 2 || verdict != "") begin
        failures++;
        env.fail($sformatf(
                 "event %0d, layers %0d and %0d shared: %0d output tracks, %0d and %0d near %s, model: %s",
                 events[i].id, layers[i], layers[i] + 1, out.tracks.size(), matched[0], matched[1],
                 "the truth", verdict == "" ? "as laid out" : verdict));
      end
    end
    env.read_check(AddrDupDropCount, 0, "duplicate removals");
    $display("dup_shared_stubs: %0d events, %0d failures", events.size(), failures);
  endtask
endclass

// the model's arithmetic on one event alone, every link good
class bht_model_trial;
  bht_model_lut lut;
  bht_model_cfg cfg;
  bht_model_engine engine;

  function new(bht_detector detector, bht_config c, bht_model_engine model_engine);
    bit [31:0] words[NumStageWords];
    foreach (words[i]) words[i] = c.word(i);
    cfg = new(words);
    lut = new();
    foreach (lut.entry[p, e]) lut.entry[p][e] = detector.table_entry(p, e);
    engine = model_engine;
  endfunction

  function bht_model_event run(bht_event ev);
    bht_model_event result = new(0, cfg, 1'b1);
    result.event_id = ev.id;
    for (int link = 0; link < NumLinks; link++) begin
      result.start_frame(link, {4'hA, 7'd0, 5'(link), 32'd0, ev.id});
      for (int k = 0; k < StubsPerFrame; k++) result.slot[link][k] = ev.slot_word(link, k);
      result.trailer_seen[link] = 1'b1;
      result.trailer_crc[link]  = result.frame_crc(link);
    end
    engine.run(result, lut);
    return result;
  endfunction
endclass

// events drawn until the model finds the wanted case in each, then sent; the model checks
// every word, and the test matches the output tracks to the generator's truth
virtual class bht_layout_test extends bht_physics_test;
  int layouts = 4;
  int tries = 20000;
  bht_config c;
  bht_model_trial trial;
  bht_event events[$];
  string notes[$];

  function new(bht_env env, string name);
    super.new(env, name);
  endfunction

  pure virtual function bht_event draw(output string note);

  // an empty string when the model's outcome is the wanted case
  pure virtual function string judge(bht_event ev, bht_model_event result);

  // generated track that holds the most stubs of a fitted track, -1 for noise or a tie
  static function int origin_of(bht_event ev, bht_model_track_t track);
    int counts[int];
    int best = -1;
    int most = 0;
    bit tie = 1'b0;
    for (int l = 0; l < NumLayers; l++) begin
      bht_stub stub;
      int origin;
      if (!track.mask[l]) continue;
      stub = ev.slots[int'(track.stub_id[l][8:4])][int'(track.stub_id[l][3:0])];
      origin = stub == null ? -1 : stub.track;
      counts[origin] = counts.exists(origin) ? counts[origin] + 1 : 1;
    end
    foreach (counts[origin]) begin
      if (counts[origin] > most) begin
        most = counts[origin];
        best = origin;
        tie  = 1'b0;
      end else if (counts[origin] == most) begin
        tie = 1'b1;
      end
    end
    return tie ? -1 : best;
  endfunction

  // layers of a fitted track that hold a stub of the generated track
  static function int stubs_of(bht_event ev, bht_model_track_t track, int origin);
    int mask = 0;
    for (int l = 0; l < NumLayers; l++) begin
      bht_stub stub;
      if (!track.mask[l]) continue;
      stub = ev.slots[int'(track.stub_id[l][8:4])][int'(track.stub_id[l][3:0])];
      if (stub != null && stub.track == origin) mask |= 1 << l;
    end
    return mask;
  endfunction

  static function int shared_count(bht_model_track_t a, bht_model_track_t b);
    int shared = 0;
    for (int l = 0; l < NumLayers; l++)
      if (a.mask[l] && b.mask[l] && a.stub_id[l] == b.stub_id[l]) shared++;
    return shared;
  endfunction

  function string describe(bht_event ev, bht_model_event result);
    string text = "";
    foreach (result.fitted[i]) begin
      bht_model_track_t track = result.fitted[i];
      text = {text, $sformatf("\n  sector %0d cand %0d from track %0d, mask %07b quality %0d phi0 %0d tanl %0d owned %0d %s",
                               track.sector, track.cand, origin_of(ev, track), track.mask,
                               track.quality, track.phi0, track.tanl,
                               bht_model_engine::owned(result.cfg, track), result.fate[i].name())};
      for (int j = 0; j < i; j++)
        if (bht_model_engine::duplicates(result.fitted[i], result.fitted[j]))
          text = {text, $sformatf(", duplicate of %0d (%0d shared)", j,
                                  shared_count(result.fitted[i], result.fitted[j]))};
    end
    return text;
  endfunction

  // layouts drawn on the test's configuration, one cycle given to the simulator every few
  // hundred tries so that it can free the trial events
  task find_layouts();
    int rejected[string];
    int count = 0;
    while (events.size() < layouts && count < tries) begin
      bht_event ev;
      string note;
      string verdict;
      count++;
      if (count % 250 == 0) env.wait_cycles(1);
      ev = draw(note);
      verdict = ev == null ? "a stub outside every module" : judge(ev, trial.run(ev));
      if (verdict != "") begin
        rejected[verdict] = rejected.exists(verdict) ? rejected[verdict] + 1 : 1;
        continue;
      end
      events.push_back(ev);
      notes.push_back(note);
    end
    $display("%s: %0d layouts in %0d tries", name, events.size(), count);
    if (events.size() < layouts) begin
      foreach (rejected[verdict]) $display("%s: %0d tries with %s", name, rejected[verdict], verdict);
      env.fail($sformatf("%0d of %0d layouts found in %0d tries", events.size(), layouts, count));
    end
  endtask

  // output tracks against the truth, each counted for its nearest generated track within the
  // window of the efficiency test; expected holds how many times each generated track must leave
  function void check_truth(int index, int expected[$]);
    bht_event ev = events[index];
    bht_out_event out = output_of(ev.id);
    int matched[$];
    string seen = "";
    bit good = 1;
    if (out == null) return;
    foreach (ev.tracks[t]) matched.push_back(0);
    foreach (out.tracks[n]) begin
      real best = 0.0;
      int nearest = -1;
      foreach (ev.tracks[t]) begin
        real dq = (real'(out.tracks[n].qpt) - 8.0 * ev.tracks[t].qpt_value) / 24.0;
        real dphi = (real'(out.tracks[n].phi0) - ev.tracks[t].phi0) / 384.0;
        real dtanl = (real'(out.tracks[n].tanl) - 512.0 * ev.tracks[t].tanl) / 64.0;
        real distance = dq * dq + dphi * dphi + dtanl * dtanl;
        if (dq > 1.0 || dq < -1.0 || dphi > 1.0 || dphi < -1.0) continue;
        if (nearest < 0 || distance < best) begin
          nearest = t;
          best = distance;
        end
      end
      if (nearest >= 0) matched[nearest]++;
      else good = 0;
      seen = {seen, $sformatf("\n  %s, nearest track %0d", out.tracks[n].describe(), nearest)};
    end
    foreach (expected[t]) if (matched[t] != expected[t]) good = 0;
    if (good) return;
    foreach (ev.tracks[t]) seen = {seen, $sformatf("\n  truth %s", ev.tracks[t].describe())};
    env.fail($sformatf("%s, event %0d: output tracks against the truth%s", notes[index], ev.id, seen));
  endfunction

  // the model's outcome when the events ran, against the layout
  function void check_model(int index);
    bht_model_event result = env.model.event_of(events[index].id);
    string verdict;
    if (result == null) return;
    verdict = judge(events[index], result);
    if (verdict != "")
      env.fail($sformatf("%s, event %0d: %s%s", notes[index], events[index].id, verdict,
                         describe(events[index], result)));
  endfunction

  // search, lock, then send with ids in sending order
  task send_layouts();
    longint first;
    find_layouts();
    start(first, c);
    env.model.keep_history = 1;
    foreach (events[i]) events[i].id = env.gen.next_id++;
    send_all(first, events);
    env.drain();
    check_clean(events);
  endtask

  virtual task run();
  endtask
endclass

// an owned four-layer track that crosses a seven-layer track and takes two of its stubs, while
// the seven-layer track lies above the upper eta boundary of eta sector 2, inside the guard
// band, and is found by both phi sectors. A wide bend tolerance lets the short track reach the
// crossing stubs, and a far z0 keeps the inner layers out of eta sector 3. The phi origins are
// moved so that both phi sectors bin the phi boundary.
class bht_dup_quality_first_test extends bht_layout_test;
  function new(bht_env env);
    super.new(env, "dup_quality_first");
  endfunction

  function bht_event draw(output string note);
    bht_event ev = new();
    bht_track_truth tracks[2];
    int cross_layer = urange(0, NumLayers - 2);
    int own[2];
    real step = uniform(1.5, 6.0) * (urange(0, 1) == 1 ? 1.0 : -1.0);
    real cross_radius = uniform(real'(SpecLayerRadius[cross_layer]), real'(SpecLayerRadius[cross_layer+1]));
    real tanl = uniform(1.03, 1.2);
    real z0 = uniform((-0.25 - tanl) * 400.0 + 20.0, (0.75 - tanl) * 1120.0 - 20.0);
    real qpt = uniform(-20.0, 20.0);
    real phi0 = real'(c.phi_boundary) + uniform(-250.0, 250.0);
    do begin
      own[0] = urange(0, NumLayers - 1);
      own[1] = urange(0, NumLayers - 1);
    end while (own[0] == own[1] || own[0] == cross_layer || own[0] == cross_layer + 1 ||
               own[1] == cross_layer || own[1] == cross_layer + 1);
    tracks[0] = env.gen.track_at(phi0, tanl, z0, qpt);
    tracks[1] = env.gen.track_at(phi0 - real'(c.k) * cross_radius * step / 65536.0,
                                 uniform(0.5, 0.95), z0, qpt + step);
    foreach (tracks[t]) begin
      tracks[t].index = t;
      ev.tracks.push_back(tracks[t]);
      for (int l = 0; l < NumLayers; l++) begin
        bht_stub stub;
        if (t == 1 && l != own[0] && l != own[1]) continue;
        stub = env.detector.make_stub(l, tracks[t].phi0, tracks[t].qpt_value, tracks[t].z0,
                                      tracks[t].tanl, env.gen.bend_noise);
        if (stub == null) return null;
        stub.track = t;
        ev.link_stubs[stub.link].push_back(stub);
      end
    end
    env.gen.shuffle_links(ev);
    ev.finalize();
    note = $sformatf("crossing between layers %0d and %0d, own layers %0d and %0d of the short track",
                     cross_layer, cross_layer + 1, own[0], own[1]);
    return ev;
  endfunction

  function string judge(bht_event ev, bht_model_event result);
    int full_fits[$];
    int short_track = -1;
    int leaving = 0;
    foreach (result.fitted[i]) begin
      bht_model_track_t track = result.fitted[i];
      if (track.mask == 'h7F && stubs_of(ev, track, 0) == 'h7F) full_fits.push_back(i);
      if (popcount(track.mask) == 4 && popcount(stubs_of(ev, track, 1)) == 2 &&
          popcount(stubs_of(ev, track, 0)) == 2 && bht_model_engine::owned(result.cfg, track))
        short_track = i;
      if (result.fate[i] == BhtModelKept && origin_of(ev, track) == 0) leaving++;
    end
    if (full_fits.size() != 2) return $sformatf("%0d seven-layer fits", full_fits.size());
    if (result.fitted[full_fits[0]].sector / 2 != 2 || result.fitted[full_fits[1]].sector / 2 != 2)
      return "seven-layer fits outside eta sector 2";
    foreach (full_fits[n]) begin
      if (bht_model_engine::owned(result.cfg, result.fitted[full_fits[n]])) return "seven-layer fit owned";
      if (!bht_model_engine::in_guard(result.cfg, result.fitted[full_fits[n]]))
        return "seven-layer fit outside its guard band";
    end
    if (short_track < 0) return "no owned four-layer fit with two stubs of each track";
    foreach (full_fits[n])
      if (!bht_model_engine::duplicates(result.fitted[short_track], result.fitted[full_fits[n]]))
        return "four-layer fit not a duplicate of both seven-layer fits";
    if (leaving != 1) return $sformatf("the seven-layer track leaves %0d times", leaving);
    return "";
  endfunction

  task run();
    bht_model_engine engine = new(env.estimator_en, env.vertex_en);
    c = env.detector.cfg.copy();
    c.phi_origin[0] = 4096 + 600;
    c.phi_origin[1] = 12288 - 600;
    c.peak_threshold = 4;
    c.min_layers = 4;
    c.bend_tol = 72;
    trial = new(env.detector, c, engine);
    send_layouts();
    foreach (events[i]) begin
      check_model(i);
      check_truth(i, '{1, 0});
    end
    $display("%s: %0d events", name, events.size());
  endtask
endclass

// two generated tracks that cross between layers 3 and 4 at a shallow angle, the second missing
// one layer; a peak between them takes stubs of both. The first beats that peak and the peak
// beats the second, while the two tracks share no stub, so both must leave.
class bht_dup_chain_test extends bht_layout_test;
  function new(bht_env env);
    super.new(env, "dup_chain");
  endfunction

  function bht_event draw(output string note);
    bht_event ev = new();
    bht_track_truth tracks[2];
    int missing = urange(0, NumLayers - 1);
    real step = uniform(2.5, 4.0) * (urange(0, 1) == 1 ? 1.0 : -1.0);
    real cross_radius = uniform(real'(SpecLayerRadius[3]), real'(SpecLayerRadius[4]));
    real tanl = (urange(0, 1) == 1 ? 0.5 : -0.5) + uniform(-0.12, 0.12);
    real z0 = uniform(-40.0, 40.0);
    real qpt = uniform(14.0, 30.0) * (urange(0, 1) == 1 ? 1.0 : -1.0);
    real phi0 = (urange(0, 1) == 1 ? 12288.0 : 4096.0) + uniform(-400.0, 400.0);
    tracks[0] = env.gen.track_at(phi0, tanl, z0, qpt);
    tracks[1] = env.gen.track_at(phi0 - real'(c.k) * cross_radius * step / 65536.0, tanl, z0,
                                 qpt + step);
    foreach (tracks[t]) begin
      tracks[t].index = t;
      ev.tracks.push_back(tracks[t]);
      for (int l = 0; l < NumLayers; l++) begin
        bht_stub stub;
        if (t == 1 && l == missing) continue;
        stub = env.detector.make_stub(l, tracks[t].phi0, tracks[t].qpt_value, tracks[t].z0,
                                      tracks[t].tanl, env.gen.bend_noise);
        if (stub == null) return null;
        stub.track = t;
        ev.link_stubs[stub.link].push_back(stub);
      end
    end
    env.gen.shuffle_links(ev);
    ev.finalize();
    note = $sformatf("crossing at radius %0.0f, q/pt step %0.2f, layer %0d missing", cross_radius,
                     step, missing);
    return ev;
  endfunction

  // x beats the peak between them, which beats z, in one sector; x and z are not duplicates,
  // come from different tracks, and are the two tracks that leave
  function string judge(bht_event ev, bht_model_event result);
    bht_model_track_t fits[$] = result.fitted;
    int chains = 0;
    int kept[2] = '{0, 0};
    foreach (fits[x]) foreach (fits[g]) foreach (fits[z]) begin
      int from_x = origin_of(ev, fits[x]);
      int from_z = origin_of(ev, fits[z]);
      if (x == g || g == z || x == z) continue;
      if (fits[x].sector != fits[g].sector || fits[g].sector != fits[z].sector) continue;
      if (from_x < 0 || from_z < 0 || from_x == from_z) continue;
      if (!bht_model_engine::duplicates(fits[x], fits[g]) ||
          !bht_model_engine::duplicates(fits[g], fits[z]) ||
          bht_model_engine::duplicates(fits[x], fits[z]))
        continue;
      if (bht_model_engine::beats(result.cfg, fits[x], fits[g]) &&
          bht_model_engine::beats(result.cfg, fits[g], fits[z]))
        chains++;
    end
    if (chains == 0) return "no chain of three fits in one sector";
    foreach (fits[i]) begin
      int origin = origin_of(ev, fits[i]);
      if (result.fate[i] != BhtModelKept) continue;
      if (origin < 0) return "a mixed fit kept";
      kept[origin]++;
    end
    if (kept[0] != 1 || kept[1] != 1)
      return $sformatf("tracks kept %0d and %0d times", kept[0], kept[1]);
    return "";
  endfunction

  task run();
    bht_model_engine engine = new(env.estimator_en, env.vertex_en);
    c = env.detector.cfg.copy();
    tries = 60000;
    trial = new(env.detector, c, engine);
    send_layouts();
    foreach (events[i]) begin
      check_model(i);
      check_truth(i, '{1, 1});
    end
    $display("%s: %0d events", name, events.size());
  endtask
endclass
// verilator lint_on DECLFILENAME
