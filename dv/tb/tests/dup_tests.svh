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
    noise = SectorCap - admitted;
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
    expected_truncated[target] += offered - SectorCap;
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
// verilator lint_on DECLFILENAME
