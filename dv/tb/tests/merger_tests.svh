// test arithmetic mixes int and longint on purpose, and class members defeat the usage check
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
typedef enum int {
  MergerKept,
  MergerOwnershipDrop,
  MergerDuplicateRemoval,
  MergerFitReject
} bht_merger_fate_e;

// a track laid out on the bench modules: one stub per layer, all in one bin of its phi sector
class bht_merger_track;
  int sector = -1;
  int phi_sector;
  int row;
  int col;
  int layers;
  int z[NumLayers];
  int residual[NumLayers];
  bht_stub stubs[NumLayers];
endclass

// what one sector makes of a laid-out track, by the rules of the specification
class bht_merger_cand;
  int sector;
  int row;
  int col;
  int cand;
  int mask;
  bit fitted;
  int quality;
  int phi0;
  int tanl;
  bht_stub stubs[NumLayers];
  bht_merger_fate_e fate;

  function int address();
    return NumCands * sector + cand;
  endfunction

  function string describe();
    return $sformatf("sector %0d cand %0d row %0d col %0d mask %07b quality %0d phi0 %0d tanl %0d %s",
                     sector, cand, row, col, mask, quality, phi0, tanl, fate.name());
  endfunction
endclass

// expected outcomes worked out from the specification, independent of the model
virtual class bht_merger_test extends bht_bench_test;
  int removals;
  int ownership_drops;
  int fit_rejects;
  int events_checked;

  function new(bht_env env, string name);
    super.new(env, name);
  endfunction

  // nearest z of the bench module grid
  static function int grid_z(real z);
    int step = int'($floor((z - ZFirst) / 8.0 + 0.5));
    if (step < 0) step = 0;
    if (step > 32 * ZBlocks - 1) step = 32 * ZBlocks - 1;
    return ZFirst + 8 * step;
  endfunction

  // a straight line in r-z, tan lambda in units of 1/512
  function bht_merger_track line_track(int phi_sector, int row, int col, int layers, real z0,
                                     real slope);
    bht_merger_track track = new();
    track.phi_sector = phi_sector;
    track.row = row;
    track.col = col;
    track.layers = layers;
    for (int l = 0; l < NumLayers; l++) begin
      track.z[l] = grid_z(z0 + slope * real'(SpecLayerRadius[l]) / 512.0);
      track.residual[l] = 0;
    end
    return track;
  endfunction

  // tan lambda of every layer placed on its own
  function bht_merger_track slope_track(int phi_sector, int row, int col, int layers,
                                      real slopes[NumLayers]);
    bht_merger_track track = line_track(phi_sector, row, col, layers, 0.0, 0.0);
    for (int l = 0; l < NumLayers; l++)
      track.z[l] = grid_z(slopes[l] * real'(SpecLayerRadius[l]) / 512.0);
    return track;
  endfunction

  function void place(bht_event ev, bht_merger_track track);
    for (int l = 0; l < NumLayers; l++) begin
      int sizes[NumLinks];
      if (!track.layers[l]) continue;
      foreach (sizes[i]) sizes[i] = ev.link_stubs[i].size();
      bench_stub(ev, l, track.phi_sector, track.row, track.col, track.z[l], track.residual[l], -1);
      foreach (sizes[i]) if (ev.link_stubs[i].size() > sizes[i]) track.stubs[l] = ev.link_stubs[i][$];
    end
  endfunction

  function bht_event track_event(bht_merger_track tracks[$]);
    bht_event ev = env.gen.new_event();
    foreach (tracks[i]) place(ev, tracks[i]);
    ev.finalize();
    return ev;
  endfunction

  static function int stub_phi(bht_merger_track track, int layer);
    return 8192 * track.phi_sector + 4 * (64 * track.row + 32 + floor_div(track.residual[layer], 64));
  endfunction

  // sector membership of a copy
  static function bit in_phi_sector(bht_config c, int phi, int p);
    if (p == 0) return phi < c.phi_boundary + c.phi_margin;
    return phi >= c.phi_boundary - c.phi_margin;
  endfunction

  static function bit in_eta_sector(bht_config c, int z, int radius, int e);
    longint scaled = 512 * longint'(z);
    bit member = 1;
    if (e > 0) member &= scaled >= longint'(c.eta_boundary[e] - c.eta_margin) * radius;
    if (e < NumEtaSectors - 1) member &= scaled < longint'(c.eta_boundary[e+1] + c.eta_margin) * radius;
    return member;
  endfunction

  static function longint saturate(longint value, int width);
    longint high = (longint'(1) << (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  // tan lambda of a fitted mask: the outer-layer line, or the regression of the estimator
  function int predict_tanl(int mask, int z[NumLayers]);
    longint n = 0, s1 = 0, s2 = 0, sz = 0, srz = 0, recip;
    int inner = -1, outer = -1;
    for (int l = 0; l < NumLayers; l++) begin
      if (!mask[l]) continue;
      if (inner < 0) inner = l;
      outer = l;
      n++;
      s1 += SpecLayerRadius[l];
      s2 += longint'(SpecLayerRadius[l]) * SpecLayerRadius[l];
      sz += z[l];
      srz += longint'(SpecLayerRadius[l]) * z[l];
    end
    if (inner < 0) return 0;
    if (!env.estimator_en) begin
      if (inner == outer) return 0;
      recip = bht_fit_calc::round_div(longint'(1) << 20, SpecLayerRadius[outer] - SpecLayerRadius[inner]);
      return int'(saturate(((longint'(z[outer]) - z[inner]) * recip) >>> 11, 12));
    end
    recip = bht_fit_calc::round_div(longint'(1) << 40, n * s2 - s1 * s1);
    return int'(saturate(((n * srz - s1 * sz) * recip) >>> 31, 12));
  endfunction

  // candidates of a laid-out track in every sector that collects enough layers in its bin
  function void predict(bht_config c, bht_merger_track track, ref bht_merger_cand cands[$]);
    for (int s = 0; s < NumSectors; s++) begin
      bht_merger_cand cand = new();
      int count[NumLayers];
      int y[NumLayers][2];
      int p = s % 2;
      int mask = 0;
      int row = -1;
      for (int l = 0; l < NumLayers; l++) begin
        int phi, local_phi;
        count[l] = 0;
        y[l][0] = 0;
        y[l][1] = 0;
        if (!track.layers[l]) continue;
        phi = stub_phi(track, l);
        if (!in_phi_sector(c, phi, p) || !in_eta_sector(c, track.z[l], SpecLayerRadius[l], s / 2))
          continue;
        local_phi = sign_extend(32'(phi - c.phi_origin[p]), 15);
        row = floor_div(local_phi, 256) + 16;
        y[l][0] = ((16 * local_phi) % 4096 + 4096) % 4096 - 2048;
        count[l] = 1;
        mask |= 1 << l;
        cand.stubs[l] = track.stubs[l];
      end
      if (popcount(mask) < (c.peak_threshold > 1 ? c.peak_threshold : 1)) continue;
      if (row < 0 || row >= NumRows) continue;
      cand.sector = s;
      cand.row = row;
      cand.col = track.col;
      if (env.estimator_en) begin
        bht_fit_calc fit = new();
        fit.run(count, y, c, s, row);
        cand.fitted = fit.fitted;
        cand.mask = fit.mask;
        cand.quality = fit.quality;
        cand.phi0 = fit.phi0;
        for (int l = 0; l < NumLayers; l++) if (!fit.mask[l]) cand.stubs[l] = null;
      end else begin
        cand.fitted = popcount(mask) >= c.min_layers;
        cand.mask = mask;
        cand.quality = popcount(mask);
        cand.phi0 = c.phi_origin[p] + 256 * (row - 16) + 128;
      end
      cand.tanl = predict_tanl(cand.mask, track.z);
      cands.push_back(cand);
    end
  endfunction

  // candidate numbers in comparator order, rows upwards and columns downwards
  static function void number(ref bht_merger_cand cands[$]);
    foreach (cands[i]) begin
      cands[i].cand = 0;
      foreach (cands[j]) begin
        if (cands[j].sector != cands[i].sector) continue;
        if (cands[j].row < cands[i].row || (cands[j].row == cands[i].row && cands[j].col > cands[i].col))
          cands[i].cand++;
      end
    end
  endfunction

  static function bit within_bounds(bht_config c, bht_merger_cand track, int phi_margin, int eta_margin);
    int p = track.sector % 2;
    int e = track.sector / 2;
    bit ok;
    if (p == 0) ok = track.phi0 < c.phi_boundary + phi_margin;
    else ok = track.phi0 >= c.phi_boundary - phi_margin;
    if (e > 0) ok &= track.tanl >= c.eta_boundary[e] - eta_margin;
    if (e < NumEtaSectors - 1) ok &= track.tanl < c.eta_boundary[e+1] + eta_margin;
    return ok;
  endfunction

  static function bit are_duplicates(bht_merger_cand a, bht_merger_cand b);
    int shared = 0;
    int distance = a.sector / 2 - b.sector / 2;
    int shorter = popcount(a.mask) < popcount(b.mask) ? popcount(a.mask) : popcount(b.mask);
    if (distance > 1 || distance < -1) return 0;
    for (int l = 0; l < NumLayers; l++)
      if (a.stubs[l] != null && a.stubs[l] == b.stubs[l]) shared++;
    return shared >= 2 && 2 * shared >= shorter;
  endfunction

  static function bit beats(bht_config c, bht_merger_cand x, bht_merger_cand y);
    bit x_owned = within_bounds(c, x, 0, 0);
    bit y_owned = within_bounds(c, y, 0, 0);
    if (x.quality != y.quality) return x.quality > y.quality;
    if (x_owned != y_owned) return x_owned;
    return x.address() < y.address();
  endfunction

  // fate of every candidate of an event; a candidate goes when a duplicate beats it that no
  // duplicate of its own beats
  static function void resolve(bht_config c, ref bht_merger_cand cands[$]);
    bit unbeaten[$];
    number(cands);
    foreach (cands[i]) begin
      unbeaten.push_back(1);
      foreach (cands[j])
        if (j != i && cands[i].fitted && cands[j].fitted && are_duplicates(cands[i], cands[j]) &&
            beats(c, cands[j], cands[i]))
          unbeaten[i] = 0;
    end
    foreach (cands[i]) begin
      bit duplicated = 0;
      bit removed = 0;
      if (!cands[i].fitted) begin
        cands[i].fate = MergerFitReject;
        continue;
      end
      foreach (cands[j]) begin
        if (j == i || !cands[j].fitted || !are_duplicates(cands[i], cands[j])) continue;
        duplicated = 1;
        if (unbeaten[j] && beats(c, cands[j], cands[i])) removed = 1;
      end
      if (!duplicated)
        cands[i].fate = within_bounds(c, cands[i], c.phi_margin, c.eta_margin) ? MergerKept : MergerOwnershipDrop;
      else cands[i].fate = removed ? MergerDuplicateRemoval : MergerKept;
    end
  endfunction

  // kept candidates in rank order
  static function void ranked(bht_merger_cand cands[$], ref bht_merger_cand kept[$]);
    kept.delete();
    foreach (cands[i]) if (cands[i].fate == MergerKept) kept.push_back(cands[i]);
    for (int i = 1; i < kept.size(); i++) begin
      for (int j = i; j > 0; j--) begin
        bht_merger_cand a = kept[j-1];
        bht_merger_cand b = kept[j];
        if (a.quality > b.quality || (a.quality == b.quality && a.address() < b.address())) break;
        kept[j-1] = b;
        kept[j] = a;
      end
    end
  endfunction

  function int output_row(bht_config c, bht_out_track track);
    int offset = ((track.phi0 - c.phi_origin[track.sector%2]) % 16384 + 16384) % 16384;
    if (offset >= 8192) offset -= 16384;
    return floor_div(offset, 256) + 16;
  endfunction

  // the event's output against the worked-out outcome, rank by rank
  function void check_event(string what, bht_event ev, bht_config c, bht_merger_cand cands[$]);
    bht_out_event out = output_of(ev.id);
    bht_merger_cand kept[$];
    bit good = 1;
    resolve(c, cands);
    ranked(cands, kept);
    foreach (cands[i]) begin
      if (cands[i].fate == MergerDuplicateRemoval) removals++;
      if (cands[i].fate == MergerOwnershipDrop) ownership_drops++;
      if (cands[i].fate == MergerFitReject) fit_rejects++;
    end
    events_checked++;
    if (out == null) begin
      env.fail($sformatf("%s: no output for event %0d", what, ev.id));
      return;
    end
    if (out.tracks.size() != kept.size() || out.event_tracks != kept.size()) good = 0;
    for (int r = 0; r < kept.size() && r < out.tracks.size(); r++) begin
      bht_out_track track = out.tracks[r];
      int expected_qpt = 8 * (2 * kept[r].col - 31);
      if (track.sector != kept[r].sector || output_row(c, track) != kept[r].row ||
          track.qpt - expected_qpt > 7 || expected_qpt - track.qpt > 7 ||
          track.quality != kept[r].quality || track.mask != kept[r].mask)
        good = 0;
    end
    if (good) return;
    env.fail($sformatf("%s: event %0d has %0d tracks (trailer %0d), expected %0d", what, ev.id,
                       out.tracks.size(), out.event_tracks, kept.size()));
    foreach (cands[i]) $display("%s: expected %s", what, cands[i].describe());
    foreach (out.tracks[i]) $display("%s: seen %s", what, out.tracks[i].describe());
  endfunction

  // counters against the worked-out totals, once every link is masked
  task check_totals();
    settle_counters();
    check_counter(AddrDupDropCount, removals, "duplicate removals");
    check_counter(AddrOwnerDropCount, ownership_drops, "ownership drops");
    check_counter(AddrFitRejectCount, fit_rejects, "fit rejects");
    $display("%s: %0d events checked, %0d duplicate removals, %0d ownership drops, %0d fit rejects",
             name, events_checked, removals, ownership_drops, fit_rejects);
  endtask

  // candidates of the tracks of one event
  function void predict_all(bht_config c, bht_merger_track tracks[$], ref bht_merger_cand cands[$]);
    cands.delete();
    foreach (tracks[i]) predict(c, tracks[i], cands);
  endfunction

  virtual task run();
  endtask
endclass

// a narrow middle eta sector with wide margins, so a track reaches three eta sectors and the
// outer two are not duplicates of each other
class bht_merger_eta_chain_test extends bht_merger_test;
  function new(bht_env env);
    super.new(env, "merger_eta_chain");
  endfunction

  function bht_merger_track flat(int row, int col, real slope);
    real slopes[NumLayers];
    foreach (slopes[l]) slopes[l] = slope;
    return slope_track(0, row, col, 'h7F, slopes);
  endfunction

  // inner layers at one slope, outer layers at another
  function bht_merger_track bent(int row, int col, real inner, real outer, int split);
    real slopes[NumLayers];
    foreach (slopes[l]) slopes[l] = l < split ? inner : outer;
    return slope_track(0, row, col, 'h7F, slopes);
  endfunction

  task run();
    longint first;
    bht_config c = bench_config();
    bht_event events[$];
    bht_merger_track layouts[$][$];
    bht_merger_track tracks[$];
    c.eta_boundary[1] = -48;
    c.eta_boundary[2] = 48;
    c.eta_boundary[3] = 400;
    c.eta_margin = 128;
    bench_start(first, c);

    // owned by the lower, the middle and the upper sector
    tracks = '{flat(1, 16, -70.0), flat(5, 12, 0.0), flat(9, 20, 70.0), flat(13, 10, -30.0)};
    layouts.push_back(tracks);
    tracks = '{flat(2, 18, 70.0), flat(6, 16, -70.0), flat(10, 9, 40.0), flat(14, 22, -40.0)};
    layouts.push_back(tracks);

    // the outer layers leave an outer sector with four layers, a fit reject, or with three
    tracks = '{bent(1, 16, -70.0, -90.0, 3), bent(5, 16, -70.0, -90.0, 4),
               bent(9, 16, 70.0, 90.0, 3), bent(13, 16, 70.0, 90.0, 4)};
    layouts.push_back(tracks);
    foreach (layouts[i]) events.push_back(track_event(layouts[i]));
    send_all(first, events);
    fillers(first + PeriodCycles * events.size(), 2);
    env.drain();

    foreach (events[i]) begin
      bht_merger_cand cands[$];
      predict_all(c, layouts[i], cands);
      check_event($sformatf("event %0d", i), events[i], c, cands);
    end
    check_totals();
  endtask
endclass

// two peaks of one track in one sector, sharing stubs through a wide bend tolerance
class bht_merger_same_sector_test extends bht_merger_test;
  function new(bht_env env);
    super.new(env, "merger_same_sector");
  endfunction

  // shared layers vote in columns 10 to 14, the low group in 6 to 10 and the high group in 14
  // to 18, so columns 10 and 14 peak and the columns between them do not
  function void double_peak(bht_event ev, bht_config c, int phi_sector, int row, int shared,
                            int low, int high, ref bht_merger_cand cands[$]);
    bht_merger_track groups[3];
    int cols[3] = '{12, 8, 16};
    int layers[3];
    bht_merger_cand peaks[2];
    layers = '{shared, low, high};
    foreach (groups[g]) begin
      groups[g] = line_track(phi_sector, row, cols[g], layers[g], -100.0, 0.0);
      place(ev, groups[g]);
    end
    foreach (peaks[n]) begin
      int count[NumLayers];
      int y[NumLayers][2];
      int mask = shared | (n == 0 ? high : low);
      int sector = 2 + phi_sector;
      peaks[n] = new();
      peaks[n].sector = sector;
      peaks[n].row = row;
      peaks[n].col = n == 0 ? 14 : 10;
      for (int l = 0; l < NumLayers; l++) begin
        count[l] = mask[l];
        y[l][0] = 0;
        y[l][1] = 0;
        if (shared[l]) peaks[n].stubs[l] = groups[0].stubs[l];
        else if (mask[l]) peaks[n].stubs[l] = groups[n == 0 ? 2 : 1].stubs[l];
      end
      peaks[n].mask = mask;
      peaks[n].quality = popcount(mask);
      peaks[n].fitted = popcount(mask) >= c.min_layers;
      if (env.estimator_en) begin
        bht_fit_calc fit = new();
        fit.run(count, y, c, sector, row);
        peaks[n].fitted = fit.fitted;
        peaks[n].quality = fit.quality;
      end
      peaks[n].phi0 = c.phi_origin[phi_sector] + 256 * (row - 16) + 128;
      peaks[n].tanl = predict_tanl(mask, groups[0].z);
      cands.push_back(peaks[n]);
    end
  endfunction

  task run();
    longint first;
    bht_config c = bench_config();
    bht_config strict;
    bht_merger_cand expected[$][$];
    bht_merger_cand cands[$];
    bht_event ev;
    c.bend_tol = 72;
    c.peak_threshold = 5;
    c.min_layers = 5;
    strict = c.copy();
    strict.min_layers = 6;
    bench_start(first, c);

    // two, one and three shared layers, in both phi sectors
    ev = env.gen.new_event();
    double_peak(ev, c, 0, 3, 'h03, 'h1C, 'h1C, cands);
    double_peak(ev, c, 0, 9, 'h01, 'h1E, 'h1E, cands);
    double_peak(ev, c, 0, 13, 'h07, 'h18, 'h18, cands);
    double_peak(ev, c, 1, 6, 'h03, 'h1C, 'h1C, cands);
    double_peak(ev, c, 1, 12, 'h30, 'h0F, 'h4E, cands);
    ev.finalize();
    cases.push_back(ev);
    case_configs.push_back(c);
    case_names.push_back("double peaks");
    expected.push_back(cands);

    // the peak that would win falls short of min_layers, or the one that would lose does
    cands.delete();
    ev = env.gen.new_event();
    double_peak(ev, strict, 0, 5, 'h03, 'h3C, 'h1C, cands);
    double_peak(ev, strict, 0, 11, 'h03, 'h1C, 'h3C, cands);
    double_peak(ev, strict, 1, 8, 'h03, 'h3C, 'h1C, cands);
    ev.finalize();
    cases.push_back(ev);
    case_configs.push_back(strict);
    case_names.push_back("double peaks with a fit reject");
    expected.push_back(cands);

    run_cases(first);
    foreach (cases[i]) check_event(case_names[i], cases[i], case_configs[i], expected[i]);
    check_totals();
  endtask
endclass

// a track copied into both phi sectors where one sector misses a layer and rejects its fit;
// the other copy has no duplicate left and must leave
class bht_merger_fit_reject_test extends bht_merger_test;
  function new(bht_env env);
    super.new(env, "merger_fit_reject");
  endfunction

  function void add_one(string label, bht_config base, int row, int odd_residual, int boundary,
                        int margin, ref bht_merger_track layouts[$]);
    bht_config c = base.copy();
    bht_merger_track track = line_track(0, row, 16, 'h7F, -100.0, 0.0);
    bht_merger_track tracks[$];
    track.residual[0] = odd_residual;
    c.phi_boundary = 256 * row + boundary;
    c.phi_margin = margin;
    tracks.push_back(track);
    cases.push_back(track_event(tracks));
    case_configs.push_back(c);
    case_names.push_back($sformatf("%s, row %0d", label, row));
    layouts.push_back(track);
  endfunction

  task run();
    longint first;
    bht_config c = bench_config();
    bht_merger_track layouts[$];
    c.phi_origin[1] = c.phi_origin[0];
    c.peak_threshold = 6;
    c.min_layers = 7;
    bench_start(first, c);

    // layer 0 sits 124 phi units above or below the other layers
    add_one("phi sector 0 short of a layer", c, 3, 1984, 150, 50, layouts);
    add_one("phi sector 1 short of a layer", c, 8, -1984, 120, 50, layouts);
    add_one("phi sector 0 short of a layer", c, 12, 1984, 150, 50, layouts);
    add_one("phi sector 1 short of a layer", c, 14, -1984, 120, 50, layouts);
    add_one("both sectors complete", c, 6, 0, 200, 300, layouts);
    add_one("both sectors complete, sector 1 owns", c, 10, 0, 100, 300, layouts);
    run_cases(first);
    foreach (cases[i]) begin
      bht_merger_cand cands[$];
      predict(case_configs[i], layouts[i], cands);
      check_event(case_names[i], cases[i], case_configs[i], cands);
    end
    check_totals();
  endtask
endclass

// events of 128 kept tracks back to back with small events whose stubs reuse the identities
// of the full event before them; ranks over equal qualities across all sectors
class bht_merger_full_event_test extends bht_merger_test;
  bht_config c;
  bht_event events[$];
  bht_merger_track layouts[$][$];
  string labels[$];

  function new(bht_env env, string name = "merger_full_event");
    super.new(env, name);
  endfunction

  function bht_config full_config();
    bht_config value = bench_config();
    value.peak_threshold = 2;
    value.min_layers = 2;
    value.eta_boundary[1] = -160;
    value.eta_boundary[2] = 100;
    value.eta_boundary[3] = 300;
    return value;
  endfunction

  // 16 candidates in every sector, some with a third layer
  function void add_full(int pattern);
    bht_merger_track tracks[$];
    for (int s = 0; s < NumSectors; s++) begin
      for (int n = 0; n < NumCands; n++) begin
        int e = s / 2;
        int layers = 'h09;
        if ((7 * n + 3 * s + pattern) % 5 == 0) layers = e == 3 ? 'h0B : 'h19;
        tracks.push_back(line_track(s % 2, 1 + 2 * (n % 8), n < 8 ? 13 : 9, layers, -100.0,
                                    256.0 * e - 256.0));
        tracks[$].sector = s;
      end
    end
    events.push_back(track_event(tracks));
    layouts.push_back(tracks);
    labels.push_back($sformatf("128 tracks, pattern %0d", pattern));
  endfunction

  // the tracks of one sector of an event, moved to phi sector 1 on the same links and slots
  function void add_moved(int from, int sector);
    bht_event source = events[from];
    bht_event ev = env.gen.new_event();
    bht_merger_track tracks[$];
    foreach (layouts[from][i]) begin
      bht_merger_track old = layouts[from][i];
      bht_merger_track track;
      if (old.sector != sector) continue;
      track = new();
      track.sector = sector + 1;
      track.phi_sector = 1;
      track.row = old.row;
      track.col = old.col;
      track.layers = old.layers;
      track.z = old.z;
      track.residual = old.residual;
      for (int l = 0; l < NumLinks; l++) begin
        for (int k = 0; k < StubsPerFrame; k++) begin
          bht_stub stub = source.slots[l][k];
          bht_stub moved;
          if (stub == null || stub != old.stubs[stub.layer]) continue;
          moved = new();
          moved.link = stub.link;
          moved.module_id = stub.module_id + ZBlocks;
          moved.strip = stub.strip;
          moved.column = stub.column;
          moved.bend = stub.bend;
          moved.layer = stub.layer;
          ev.slots[l][k] = moved;
          track.stubs[stub.layer] = moved;
        end
      end
      tracks.push_back(track);
    end
    events.push_back(ev);
    layouts.push_back(tracks);
    labels.push_back($sformatf("sector %0d of the event before, moved to sector %0d", sector,
                               sector + 1));
  endfunction

  function void add_empty();
    bht_merger_track none[$];
    events.push_back(env.gen.empty_event());
    layouts.push_back(none);
    labels.push_back("empty event");
  endfunction

  function void check_all();
    foreach (events[i]) begin
      bht_merger_cand cands[$];
      predict_all(c, layouts[i], cands);
      check_event($sformatf("%s (event %0d)", labels[i], i), events[i], c, cands);
    end
  endfunction

  task run();
    longint first;
    c = full_config();
    bench_start(first, c);
    add_full(0);
    add_moved(0, 2);
    add_full(1);
    add_empty();
    add_full(2);
    add_full(3);
    add_moved(5, 4);
    add_full(4);
    add_moved(7, 0);
    send_all(first, events);
    fillers(first + PeriodCycles * events.size(), 2);
    env.drain();
    check_all();
    check_totals();
  endtask
endclass

// duplicate removals beyond 65535: every track reaches two phi and two eta sectors, so each
// event removes 96 copies
class bht_merger_removal_saturation_test extends bht_merger_test;
  localparam int PerEvent = 96;
  bht_event samples[$];
  bht_merger_cand sample_cands[$][$];
  longint first_start;

  function new(bht_env env);
    super.new(env, "merger_removal_saturation");
  endfunction

  function bht_config overlap_config();
    bht_config value = bench_config();
    value.phi_origin[1] = value.phi_origin[0];
    value.phi_boundary = 2048;
    value.phi_margin = 2048;
    value.eta_boundary[1] = -250;
    value.eta_boundary[2] = 0;
    value.eta_boundary[3] = 240;
    value.eta_margin = 64;
    value.peak_threshold = 2;
    value.min_layers = 2;
    return value;
  endfunction

  function void layout(ref bht_merger_track tracks[$]);
    tracks.delete();
    for (int n = 0; n < NumCands; n++) begin
      tracks.push_back(line_track(0, 1 + 2 * (n % 8), n < 8 ? 14 : 10, 'h09, -4.0, -256.0));
      tracks.push_back(line_track(0, 1 + 2 * (n % 8), n < 8 ? 14 : 10, 'h09, -4.0, 256.0));
    end
  endfunction

  // next period start of the running timer, clear of the traffic so far
  function longint next_period();
    return first_start + longint'(PeriodCycles) *
        ((env.cycle + 60 - first_start) / longint'(PeriodCycles) + 1);
  endfunction

  // a round of events, then the counter once the links are masked
  task round(bht_config c, int count, int expected, longint start, ref int sent);
    bht_event events[$];
    for (int i = 0; i < count; i++) begin
      bht_merger_track tracks[$];
      layout(tracks);
      events.push_back(track_event(tracks));
      if (i % 64 == 0) begin
        bht_merger_cand cands[$];
        int per_event = 0;
        predict_all(c, tracks, cands);
        resolve(c, cands);
        foreach (cands[n]) if (cands[n].fate == MergerDuplicateRemoval) per_event++;
        if (per_event != PerEvent)
          $fatal(1, "merger_removal_saturation: the layout removes %0d copies, not %0d", per_event, PerEvent);
        samples.push_back(events[$]);
        sample_cands.push_back(cands);
      end
    end
    send_all(start, events);
    sent += count;
    env.drain();
    settle_counters();
    check_counter(AddrDupDropCount, expected, $sformatf("duplicate removals after %0d events", sent));
  endtask

  // the quiet periods between rounds take event ids too, so each round starts well clear of them
  task resume(bht_config c, output longint start);
    env.commit(c);
    env.gen.next_id += 16'd1000;
    start = next_period();
  endtask

  task run();
    longint start;
    int sent = 0;
    bht_config c = overlap_config();
    env.watchdog_limit = 60000 + PeriodCycles * 800;
    bench_start(start, c);
    first_start = start;

    // 300 events count exactly, 400 more go past saturation
    round(c, 300, 300 * PerEvent, start, sent);
    resume(c, start);
    round(c, 400, 65535, start, sent);

    env.write(AddrCtrl, 32'h4);
    check_counter(AddrDupDropCount, 0, "duplicate removals after a clear");
    resume(c, start);
    round(c, 2, 2 * PerEvent, start, sent);
    foreach (samples[i]) check_event($sformatf("sample %0d", i), samples[i], c, sample_cands[i]);
  endtask
endclass

// ownership drops past 65535. No stub is copied with both margins at 0, and every track fits a
// tan lambda outside the eta sector that holds both its stubs, so each event drops 128 tracks
class bht_owner_drop_saturation_test extends bht_merger_test;
  localparam int PerEvent = NumSectors * NumCands;
  bht_config busy;
  bht_config quiet;
  bht_event samples[$];
  bht_merger_cand sample_cands[$][$];
  longint first;
  int sent;

  function new(bht_env env);
    super.new(env, "owner_drop_saturation");
  endfunction

  // eta boundaries at -200, 0 and 200 in units of 1/512
  function bht_config owner_config();
    bht_config value = bench_config();
    value.eta_boundary[1] = -200;
    value.eta_boundary[2] = 0;
    value.eta_boundary[3] = 200;
    value.peak_threshold = 2;
    value.min_layers = 2;
    return value;
  endfunction

  // layers 0 and 6 only, with a z offset that keeps both stubs inside their eta sector while the
  // line through them has a tan lambda of about 30, 23, -24 and -31 in eta sectors 0 to 3
  function void layout(ref bht_merger_track tracks[$]);
    int inner_z[NumEtaSectors] = '{-1004, -100, 100, 1004};
    int outer_z[NumEtaSectors] = '{-900, -20, 20, 900};
    tracks.delete();
    for (int s = 0; s < NumSectors; s++) begin
      for (int n = 0; n < NumCands; n++) begin
        bht_merger_track track = line_track(s % 2, 1 + 2 * (n % 8), n < 8 ? 14 : 10, 'h41, 0.0, 0.0);
        track.z[0] = inner_z[s/2];
        track.z[NumLayers-1] = outer_z[s/2];
        tracks.push_back(track);
      end
    end
  endfunction

  function longint period_after(longint cycle);
    return first + PeriodCycles * ((cycle - first) / PeriodCycles + 1);
  endfunction

  task read_exact(bit [15:0] addr, output bit [31:0] data);
    bht_apb_item item = new();
    item.addr = addr;
    env.apb_do(item);
    data = item.rdata;
    if (!item.exact) env.fail($sformatf("read of %h not predicted exactly by the model", addr));
  endtask

  // events from a period start on, with the links enabled for those periods only. The two sets
  // differ in the link enable word alone, so one staging write and the commit fit in the first
  // period of a one-event round
  task round(int count, int expected);
    bht_event events[$];
    longint start;
    longint last;
    env.write(AddrStageBase, busy.word(0));
    start = period_after(env.cycle + 2);
    env.wait_until(start + 2);
    env.write(AddrCtrl, 32'h1);
    env.active = busy.copy();
    start += PeriodCycles;

    // the quiet periods since the last round have taken event ids too
    env.gen.next_id += 16'd1000;
    for (int i = 0; i < count; i++) begin
      bht_merger_track tracks[$];
      layout(tracks);
      events.push_back(track_event(tracks));
      if (i == 0 || i == count - 1) begin
        bht_merger_cand cands[$];
        int drops = 0;
        predict_all(busy, tracks, cands);
        resolve(busy, cands);
        foreach (cands[n]) if (cands[n].fate == MergerOwnershipDrop) drops++;
        if (drops != PerEvent || cands.size() != PerEvent)
          $fatal(1, "owner_drop_saturation: the layout gives %0d candidates and %0d ownership drops, not %0d",
                 cands.size(), drops, PerEvent);
        samples.push_back(events[$]);
        sample_cands.push_back(cands);
      end
    end
    send_all(start, events);

    env.wait_until(start + 2);
    env.write(AddrStageBase, quiet.word(0));
    last = start + PeriodCycles * (count - 1);
    env.wait_until(last + 2);
    env.write(AddrCtrl, 32'h1);
    env.active = quiet.copy();
    if (env.cycle >= last + PeriodCycles)
      env.fail($sformatf("quiet set committed at cycle %0d, after the period of the last event", env.cycle));
    sent += count;
    env.wait_until(last + env.latency + 3 * PeriodCycles);
    check_counter(AddrOwnerDropCount, expected, $sformatf("ownership drops after %0d events", sent));
  endtask

  // every other counter against the model, and against the count of the test where it has one
  task check_others(string what, int locks);
    bit [31:0] data;
    for (int l = 0; l < NumLinks; l++) begin
      for (int k = 0; k < NumErrorKinds; k++) begin
        read_exact(16'(AddrLinkCountBase + 32 * l + 4 * k), data);
        if (data != 0) env.fail($sformatf("%s: link %0d counter %0d reads %0d", what, l, k, data));
      end
    end
    for (int s = 0; s < NumSectors; s++) begin
      read_exact(16'(AddrTruncCountBase + 4 * s), data);
      if (data != 0) env.fail($sformatf("%s: truncation counter %0d reads %0d", what, s, data));
      read_exact(16'(AddrOverflowCountBase + 4 * s), data);
      if (data != 0) env.fail($sformatf("%s: overflow counter %0d reads %0d", what, s, data));
    end
    read_exact(AddrBendDropCount, data);
    if (data != 0) env.fail($sformatf("%s: bend-filter drops read %0d", what, data));
    read_exact(AddrFitRejectCount, data);
    if (data != 0) env.fail($sformatf("%s: fit rejects read %0d", what, data));
    read_exact(AddrDupDropCount, data);
    if (data != 0) env.fail($sformatf("%s: duplicate removals read %0d", what, data));
    read_exact(AddrLockCount, data);
    if (data != locks) env.fail($sformatf("%s: locks read %0d, expected %0d", what, data, locks));
    read_exact(AddrResyncCount, data);
    $display("%s: resynchronizations read %0d", name, data);

    // the event counter counts every period while locked, so the model may not predict it
    env.read(AddrEventCount, data);
  endtask

  task run();
    longint lock;
    busy = owner_config();
    quiet = busy.copy();
    quiet.link_enable = '0;

    // links masked from the first period start on
    env.wait_until(env.reset_to[0] + 3);
    program_bench();
    env.commit(busy);
    env.write_staging(quiet);
    lock = env.lock_at(env.next_start());
    first = lock + PeriodCycles;
    env.wait_until(lock + 2 * Skew + 4);
    env.write(AddrCtrl, 32'h1);
    env.active = quiet.copy();
    env.wait_until(first + 2);

    // one event short of saturation, the event that passes it, then three more
    round(511, 511 * PerEvent);
    round(1, 65535);
    round(3, 65535);
    check_others("after 515 events", 1);

    env.write(AddrCtrl, 32'h4);
    env.wait_cycles(4);
    check_counter(AddrOwnerDropCount, 0, "ownership drops after a clear");
    round(2, 2 * PerEvent);
    check_others("two events after the clear", 0);
    foreach (samples[i]) check_event($sformatf("sample %0d", i), samples[i], busy, sample_cands[i]);
  endtask
endclass

// phi boundary, phi margin and eta margin committed in every period, each event checked with
// its own set
class bht_merger_config_per_event_test extends bht_merger_test;
  int event_count = 40;

  function new(bht_env env, string name = "merger_config_per_event");
    super.new(env, name);
  endfunction

  function bht_config base_config();
    bht_config value = bench_config();
    value.phi_origin[1] = value.phi_origin[0];
    value.eta_boundary[1] = -1024;
    value.eta_boundary[2] = 0;
    value.eta_boundary[3] = 1024;
    value.peak_threshold = 2;
    value.min_layers = 2;
    return value;
  endfunction

  // boundaries on and around the tracks, and sums past both ends of the phi range
  virtual function bht_config draw(bht_config base, int index);
    bht_config value = base.copy();
    int edges[13] = '{0, 20, 35, 36, 38, 39, 41, 42, 46, 47, 60, 200, 500};
    case (index % 5)
      0: begin
        value.phi_boundary = 256 * urange(0, 16) + 128;
        value.phi_margin = 256 * urange(0, 4);
      end
      1: begin
        value.phi_boundary = urange(0, 300);
        value.phi_margin = urange(300, 4095);
      end
      2: begin
        value.phi_boundary = urange(14000, 16383);
        value.phi_margin = urange(2000, 4095);
      end
      3: begin
        value.phi_boundary = urange(0, 4300);
        value.phi_margin = 0;
      end
      default: begin
        value.phi_boundary = urange(0, 4300);
        value.phi_margin = urange(0, 2500);
      end
    endcase
    value.eta_margin = edges[urange(0, 12)];
    return value;
  endfunction

  // tracks on both sides of the middle eta boundary
  function void layout(ref bht_merger_track tracks[$]);
    tracks.delete();
    for (int n = 0; n < 8; n++)
      tracks.push_back(line_track(0, 1 + 2 * n, 16, 'h09, -4.0, n % 2 ? 40.0 : -40.0));
  endfunction

  task run();
    longint first;
    bht_config c = base_config();
    bht_config sets[$];
    bht_event events[$];
    bht_merger_track layouts[$][$];
    int words[3] = '{2, 4, 5};
    bench_start(first, c);
    for (int i = 0; i < event_count; i++) begin
      bht_merger_track tracks[$];
      layout(tracks);
      events.push_back(track_event(tracks));
      layouts.push_back(tracks);
      env.send(first + PeriodCycles * i, events[i]);
    end
    sets.push_back(c);

    // one commit in every period, all of it between the period starts around it
    for (int i = 1; i < event_count; i++) begin
      bht_config next = draw(c, i);
      bht_apb_item item = new();
      env.wait_until(first + PeriodCycles * (i - 1) + urange(1, 12));
      foreach (words[n]) if (next.word(words[n]) != env.active.word(words[n]))
        env.post_write(16'(AddrStageBase + 4 * words[n]), next.word(words[n]));
      item.write = 1'b1;
      item.addr = AddrCtrl;
      item.wdata = 32'h1;
      env.apb_do(item);
      if (item.done_cycle >= first + PeriodCycles * i)
        env.fail($sformatf("commit for event %0d completed at cycle %0d, too late", i, item.done_cycle));
      env.active = next.copy();
      sets.push_back(next);
    end
    env.drain();

    foreach (events[i]) begin
      bht_merger_cand cands[$];
      predict_all(sets[i], layouts[i], cands);
      check_event($sformatf("event %0d, phi boundary %0d margin %0d, eta margin %0d", i,
                            sets[i].phi_boundary, sets[i].phi_margin, sets[i].eta_margin),
                  events[i], sets[i], cands);
    end
    check_totals();
  endtask
endclass

// margins wider than half a sector, so a stub reaches up to eight sectors
class bht_merger_wide_margins_test extends bht_merger_config_per_event_test;
  function new(bht_env env);
    super.new(env, "merger_wide_margins");
    event_count = 24;
  endfunction

  function bht_config draw(bht_config base, int index);
    bht_config value = base.copy();
    value.eta_boundary[1] = -urange(40, 300);
    value.eta_boundary[3] = urange(40, 300);
    value.eta_margin = urange(0, 700);
    value.phi_boundary = urange(0, 4300);
    value.phi_margin = urange(0, 4095);
    return value;
  endfunction
endclass

// a re-lock and a reset while the duplicate remover and the ranking hold a full event, each
// followed by events that reuse the flushed event's stub identities
class bht_merger_flush_test extends bht_merger_full_event_test;
  function new(bht_env env);
    super.new(env, "merger_flush");
  endfunction

  task flushed_round(longint start, bit by_reset, output longint next);
    int base = events.size();
    longint when;
    string flush = "re-lock";
    if (by_reset) flush = "reset";

    // the idle periods since the last round have taken the next event ids
    if (base > 0) env.gen.next_id += 16'd1000;
    add_full(base);
    add_full(base + 1);
    env.send(start, events[base], 0);
    env.send(start + PeriodCycles, events[base + 1], 0);

    // the first event is in its duplicate decision and ranking, the second in its intake
    when = start + env.latency - (by_reset ? 100 : 70);
    env.wait_until(when - 1);
    if (by_reset) begin
      env.reset(3);
      env.phy.flush();
      program_bench();
      env.commit(c);
    end else begin
      env.write(AddrCtrl, 32'h2);
    end
    $display("merger_flush: %s at cycle %0d, %0d cycles after the period start of event %0d", flush,
             when, when - start, events[base].id);

    // after the lock, the flushed sector moved to a neighbour, then a full event
    start = env.lock_at(env.next_start()) + PeriodCycles;
    add_moved(base, 2);
    add_moved(base + 1, 4);
    add_full(base + 2);
    for (int i = base + 2; i < events.size(); i++) env.send(start + PeriodCycles * (i - base - 2), events[i]);
    fillers(start + PeriodCycles * (events.size() - base - 2), 2);
    env.drain();
    for (int i = base + 2; i < events.size(); i++) begin
      bht_merger_cand cands[$];
      predict_all(c, layouts[i], cands);
      check_event($sformatf("%s (after the %s)", labels[i], flush), events[i], c, cands);
    end
    next = start + longint'(PeriodCycles) * ((env.cycle + 60 - start) / longint'(PeriodCycles) + 1);
  endtask

  task run();
    longint first, next;
    env.monitor.allow_cut = 1'b1;
    c = full_config();
    bench_start(first, c);
    flushed_round(first, 0, next);
    flushed_round(next, 1, next);
  endtask
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on DECLFILENAME
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
