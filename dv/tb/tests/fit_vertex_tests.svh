// test arithmetic mixes int and longint on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// estimator arithmetic of one candidate, used to lay out the cases and to check their outcome
class bht_fit_calc;
  bit fitted;
  int mask;
  int quality;
  longint first[NumLayers];
  longint a;
  longint b;
  longint chi2;
  int phi0;

  static function longint radius(int layer);
    return longint'(SpecLayerRadius[layer]);
  endfunction

  // nearest integer of num / den for positive operands, halves up
  static function longint round_div(longint num, longint den);
    return (2 * num + den) / (2 * den);
  endfunction

  static function longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  // layers whose nearest stub to the line estimate lies within the cut, and those stubs
  static function int select(int count[NumLayers], int y[NumLayers][2], longint line[NumLayers],
                             int cut, ref longint chosen[NumLayers]);
    int kept = 0;
    for (int l = 0; l < NumLayers; l++) begin
      bit best = 1'b0;
      if (count[l] == 0) continue;
      if (count[l] == 2 && magnitude(y[l][1] - line[l]) < magnitude(y[l][0] - line[l])) best = 1'b1;
      if (magnitude(y[l][best] - line[l]) > cut) continue;
      kept |= 1 << l;
      chosen[l] = y[l][best];
    end
    return kept;
  endfunction

  // sum over the stubbed layers of the nearer stub's distance to the line, each clipped at one
  // past the cut
  static function longint cost(int count[NumLayers], int y[NumLayers][2], longint line[NumLayers],
                               int cut);
    longint sum = 0;
    for (int l = 0; l < NumLayers; l++) begin
      longint distance;
      if (count[l] == 0) continue;
      distance = magnitude(y[l][0] - line[l]);
      if (count[l] == 2 && magnitude(y[l][1] - line[l]) < distance)
        distance = magnitude(y[l][1] - line[l]);
      sum += distance > cut ? cut + 1 : distance;
    end
    return sum;
  endfunction

  function void run(int count[NumLayers], int y[NumLayers][2], bht_config c, int sector, int row);
    int single[$];
    int ends[3][2];
    int lines = 0;
    longint chosen[NumLayers];
    longint n, s1, s2, sy, sry, recip, sum;
    longint cheapest = 0;

    // first estimate: lines through the outer single-stub layers, and with three or more of
    // them through the second innermost or the second outermost, the cheapest line
    for (int l = 0; l < NumLayers; l++) if (count[l] == 1) single.push_back(l);
    if (single.size() >= 2) begin
      ends[0] = '{single[0], single[$]};
      lines = 1;
    end
    if (single.size() >= 3) begin
      ends[1] = '{single[1], single[$]};
      ends[2] = '{single[0], single[$-1]};
      lines = 3;
    end
    for (int l = 0; l < NumLayers; l++) first[l] = single.size() == 1 ? y[single[0]][0] : 0;
    mask = lines == 0 ? select(count, y, first, c.residual_cut, chosen) : 0;
    for (int i = 0; i < lines; i++) begin
      longint line[NumLayers];
      longint trial[NumLayers];
      int inner = ends[i][0];
      int outer = ends[i][1];
      int kept;
      longint line_cost;
      longint slope = longint'(y[outer][0] - y[inner][0]) *
          round_div(longint'(1) << 20, radius(outer) - radius(inner));
      for (int l = 0; l < NumLayers; l++)
        line[l] = y[inner][0] + ((slope * (radius(l) - radius(inner))) >>> 20);
      kept = select(count, y, line, c.residual_cut, trial);
      line_cost = cost(count, y, line, c.residual_cut);
      if (i == 0 || line_cost < cheapest) begin
        cheapest = line_cost;
        mask = kept;
        first = line;
        chosen = trial;
      end
    end
    n = popcount(mask);
    fitted = n >= 2 && n >= c.min_layers;
    if (!fitted) return;

    // regression over the nominal radii
    s1 = 0;
    s2 = 0;
    sy = 0;
    sry = 0;
    for (int l = 0; l < NumLayers; l++) begin
      if (!mask[l]) continue;
      s1 += radius(l);
      s2 += radius(l) * radius(l);
      sy += chosen[l];
      sry += radius(l) * chosen[l];
    end
    recip = round_div(longint'(1) << 40, n * s2 - s1 * s1);
    a = ((s2 * sy - s1 * sry) * recip) >>> 40;
    b = ((n * sry - s1 * sy) * recip) >>> 30;

    sum = 0;
    for (int l = 0; l < NumLayers; l++) begin
      longint difference;
      if (!mask[l]) continue;
      difference = chosen[l] - a - ((b * radius(l)) >>> 10);
      sum += difference * difference;
    end
    chi2 = sum >> 8;
    if (chi2 > 4095) chi2 = 4095;
    fitted = chi2 <= c.chi2_cut;
    if (!fitted) return;

    quality = int'(n);
    if (chi2 > (c.chi2_cut >> 2)) quality--;
    if (chi2 > (c.chi2_cut >> 1)) quality--;
    if (quality < 0) quality = 0;
    phi0 = c.phi_origin[sector%2] + 256 * (row - 16) + int'((2048 + a) >>> 4);
  endfunction
endclass

// one candidate of a directed case: its bin, its z line and the residual of every stub
class bht_bench_cand;
  int sector;
  int row;
  int col = 16;
  int z0 = -100;
  int slope;
  int layers = 'h7F;
  int residual[NumLayers];
  int second_layers;
  int second_residual[NumLayers];
  bht_fit_calc fit;
  string name;

  function new(int sector, int row, int col = 16, int z0 = -100);
    this.sector = sector;
    this.row = row;
    this.col = col;
    this.z0 = z0;
    foreach (residual[l]) residual[l] = 0;
    foreach (second_residual[l]) second_residual[l] = 0;
  endfunction

  function int vertex_bin();
    return (z0 + 1024) >>> 3;
  endfunction

  function void predict(bht_config c);
    int count[NumLayers];
    int y[NumLayers][2];
    for (int l = 0; l < NumLayers; l++) begin
      count[l] = layers[l] ? 1 + second_layers[l] : 0;
      y[l][0] = residual[l];
      y[l][1] = second_residual[l];
    end
    fit = new();
    fit.run(count, y, c, sector, row);
  endfunction
endclass

// cases on a table of made-up modules: with K = 0 every layer of a track sees the same local
// phi, so a stub lands on any wanted row and residual, and a z pitch of 8 puts it on any vertex
// bin; every module type sits on every link, so a case can spread its stubs freely
virtual class bht_bench_test extends bht_physics_test;
  localparam int ZBlocks = 8;
  localparam int ExtremeBlock = 4;
  localparam int GeneralTypes = NumLayers * NumPhiSectors * ZBlocks;
  localparam int BenchTypes = GeneralTypes + 2 * NumLayers;
  localparam int ZFirst = -1020;

  bht_event cases[$];
  bht_config case_configs[$];
  string case_names[$];
  longint case_t0[$];
  bht_bench_cand case_cands[$][$];

  function new(bht_env env, string name);
    super.new(env, name);
  endfunction

  function bht_config bench_config();
    bht_config c = new();
    c.k = 0;
    c.qpt_gain = 2048;
    c.bend_tol = 8;
    c.peak_threshold = 4;
    c.min_layers = 5;
    c.phi_margin = 0;
    c.eta_boundary[1] = -2048;
    c.eta_boundary[2] = 2047;
    c.eta_boundary[3] = 2047;
    c.eta_margin = 0;
    c.residual_cut = 4095;
    c.chi2_cut = 4095;
    return c;
  endfunction

  // general types by layer, phi sector and z block, bend scale 16; the extreme types reach
  // columns 0 and 31 in phi sector 1 and z block ExtremeBlock
  static function word_t bench_entry(int index);
    word_t value = '0;
    int layer, phi_sector, block, scale;
    if (index < GeneralTypes) begin
      layer = index / (NumPhiSectors * ZBlocks);
      phi_sector = (index / ZBlocks) % NumPhiSectors;
      block = index % ZBlocks;
      scale = 16;
    end else begin
      layer = (index - GeneralTypes) / 2;
      phi_sector = 1;
      block = ExtremeBlock;
      scale = ((index - GeneralTypes) % 2) ? -31 : 31;
    end
    value[63] = 1'b1;
    value[62:60] = 3'(layer);
    value[59:48] = 12'(SpecLayerRadius[layer]);
    value[47:34] = 14'(phi_sector * 8192);
    value[33:26] = 8'd64;
    value[25:12] = 14'(ZFirst + 256 * block);
    value[11:6] = 6'd8;
    value[5:0] = 6'(scale);
    return value;
  endfunction

  task program_bench();
    for (int link = 0; link < NumLinks; link++) begin
      for (int index = 0; index < BenchTypes; index++) begin
        word_t entry = bench_entry(index);
        int offset = AddrLutPairStride * (link / 2) + 8 * (128 * (link % 2) + index);
        bit [15:0] addr = 16'(AddrLutBase + offset);
        env.post_write(addr, entry[31:0]);
        env.post_write(addr + 4, entry[63:32]);
      end
    end
    env.apb_drain();
  endtask

  task bench_start(output longint first, input bht_config c);
    longint lock;
    env.wait_until(env.reset_to[0] + 3);
    program_bench();
    env.commit(c);
    lock  = env.lock_at(env.next_start());
    first = lock + PeriodCycles;
  endtask

  // one stub on the least loaded link
  function void bench_stub(bht_event ev, int layer, int phi_sector, int row, int col, int z,
                           int residual, int track);
    bht_stub stub = new();
    int strip = 64 * row + 32 + floor_div(residual, 64);
    int start = $urandom % NumLinks;
    int link = -1;
    int block, type_index;
    if (residual % 64 != 0 || strip < 0 || strip > 1023)
      $fatal(1, "bench stub: row %0d residual %0d out of reach", row, residual);
    if ((z - ZFirst) % 8 != 0 || z < ZFirst || z > ZFirst + 256 * ZBlocks - 8)
      $fatal(1, "bench stub: z %0d not on the module grid", z);
    block = (z - ZFirst) / 256;
    if (col >= 8 && col <= 23) begin
      type_index = (layer * NumPhiSectors + phi_sector) * ZBlocks + block;
      stub.bend = 2 * col - 31;
    end else if ((col == 0 || col == 31) && phi_sector == 1 && block == ExtremeBlock) begin
      type_index = GeneralTypes + 2 * layer + (col == 31);
      stub.bend = -16;
    end else begin
      $fatal(1, "bench stub: column %0d not reachable in phi sector %0d z %0d", col, phi_sector, z);
    end
    for (int i = 0; i < NumLinks; i++) begin
      int candidate = (start + i) % NumLinks;
      if (ev.link_stubs[candidate].size() >= StubsPerFrame) continue;
      if (link < 0 || ev.link_stubs[candidate].size() < ev.link_stubs[link].size())
        link = candidate;
    end
    if (link < 0) $fatal(1, "bench stub: every link is full");
    stub.link = link;
    stub.module_id = type_index;
    stub.layer = layer;
    stub.strip = strip;
    stub.column = ((z - ZFirst) % 256) / 8;
    stub.track = track;
    ev.link_stubs[link].push_back(stub);
  endfunction

  function int z_at(bht_bench_cand cand, int layer);
    longint product = longint'(cand.slope) * SpecLayerRadius[layer];
    if (product % 512 != 0) $fatal(1, "bench track: slope %0d off the z grid", cand.slope);
    return cand.z0 + int'(product / 512);
  endfunction

  function void add_cand(bht_event ev, bht_bench_cand cand);
    bht_track_truth truth = new();
    int phi_sector = cand.sector % 2;
    truth.index = ev.tracks.size();
    truth.qpt_value = 2 * cand.col - 31;
    truth.phi0 = detector_origin(phi_sector) + 256 * (cand.row - 16) + 128;
    truth.z0 = cand.z0;
    truth.tanl = real'(cand.slope) / 512.0;
    ev.tracks.push_back(truth);
    for (int l = 0; l < NumLayers; l++) begin
      if (!cand.layers[l]) continue;
      bench_stub(ev, l, phi_sector, cand.row, cand.col, z_at(cand, l), cand.residual[l],
                 truth.index);
      if (cand.second_layers[l])
        bench_stub(ev, l, phi_sector, cand.row, cand.col, z_at(cand, l), cand.second_residual[l],
                   -1);
    end
  endfunction

  function int detector_origin(int phi_sector);
    return phi_sector ? 12288 : 4096;
  endfunction

  // a case is one event with its own configuration and candidates
  function void add_case(string name, bht_config c, bht_bench_cand cands[$]);
    bht_event ev = env.gen.new_event();
    foreach (cands[i]) add_cand(ev, cands[i]);
    ev.finalize();
    cases.push_back(ev);
    case_configs.push_back(c);
    case_names.push_back(name);
    case_cands.push_back(cands);
  endfunction

  // changed staging words, then the commit; returns the cycle the commit completed
  task commit_changes(bht_config next, output longint done);
    bht_apb_item item = new();
    for (int i = 0; i < NumStageWords; i++)
      if (next.word(i) != env.active.word(i))
        env.post_write(16'(AddrStageBase + 4 * i), next.word(i));
    item.write = 1'b1;
    item.addr = AddrCtrl;
    item.wdata = 32'h1;
    env.apb_do(item);
    done = item.done_cycle;
    env.active = next.copy();
  endtask

  // cases every other period with empty events between them, so that each commit lands in
  // the period before its case
  task run_cases(longint first);
    bit [15:0] id = env.gen.next_id;
    foreach (cases[i]) begin
      bht_event filler = env.gen.empty_event();
      cases[i].id = id++;
      filler.id = id++;
      case_t0.push_back(first + 2 * PeriodCycles * i);
      env.send(case_t0[i], cases[i]);
      env.send(case_t0[i] + PeriodCycles, filler);
    end
    env.gen.next_id = id;
    foreach (cases[i]) begin
      longint done;
      if (!same_config(case_configs[i], env.active)) begin
        env.wait_until(case_t0[i] - 2 * PeriodCycles + 6);
        commit_changes(case_configs[i], done);
        if (done >= case_t0[i] || done <= case_t0[i] - 2 * PeriodCycles)
          env.fail($sformatf("%s: commit at cycle %0d misses the period before %0d", case_names[i],
                             done, case_t0[i]));
      end
    end
    env.drain();
  endtask

  static function bit same_config(bht_config x, bht_config y);
    for (int i = 0; i < NumStageWords; i++) if (x.word(i) != y.word(i)) return 0;
    return 1;
  endfunction

  function int track_row(bht_out_track track);
    return floor_div(track.phi0 - detector_origin(track.sector % 2), 256) + 16;
  endfunction

  // output track of a candidate, by sector and row
  function bht_out_track track_of(bht_out_event out, bht_bench_cand cand);
    if (out == null) return null;
    foreach (out.tracks[i])
    if (out.tracks[i].sector == cand.sector && track_row(out.tracks[i]) == cand.row)
      return out.tracks[i];
    return null;
  endfunction

  // vertex of the output tracks by the rule of the specification; checks the header and the
  // flags and returns the vertex bin and the largest bin value
  function int check_vertex(bht_out_event out, bht_config c, string what, output int largest);
    int histogram[NumVertexBins];
    longint best = -1;
    int vertex = 0;
    bit is_tagged;
    largest = 0;
    if (out == null) begin
      env.fail($sformatf("%s: no output", what));
      return -1;
    end
    foreach (histogram[b]) histogram[b] = 0;
    foreach (out.tracks[i]) begin
      int index = (out.tracks[i].qpt < 0 ? -out.tracks[i].qpt : out.tracks[i].qpt) >> 3;
      int bin = (out.tracks[i].z0 + 1024) >> 3;
      if (index > 31) index = 31;
      histogram[bin] += c.vertex_weight[index];
      if (histogram[bin] > 65535) histogram[bin] = 65535;
      if (histogram[bin] > largest) largest = histogram[bin];
    end
    is_tagged = env.vertex_en && out.tracks.size() > 0;
    if (is_tagged) begin
      for (int b = 0; b < NumVertexBins; b++) begin
        longint window = histogram[b];
        if (b > 0) window += histogram[b-1];
        if (b < NumVertexBins - 1) window += histogram[b+1];
        if (window > best) begin
          best = window;
          vertex = b;
        end
      end
    end
    if (out.vertex_tagged != is_tagged || out.vertex_bin != vertex)
      env.fail($sformatf(
               "%s: header tagged %0d bin %0d, expected tagged %0d bin %0d",
               what,
               out.vertex_tagged,
               out.vertex_bin,
               is_tagged,
               vertex
               ));
    foreach (out.tracks[i]) begin
      int distance = ((out.tracks[i].z0 + 1024) >> 3) - vertex;
      bit primary = is_tagged && (distance < 0 ? -distance : distance) <= c.vertex_window;
      if (out.tracks[i].vertex != primary)
        env.fail($sformatf(
                 "%s: vertex flag %0d, expected %0d for %s",
                 what,
                 out.tracks[i].vertex,
                 primary,
                 out.tracks[i].describe()
                 ));
    end
    return vertex;
  endfunction

  // counters settle once every link is masked
  task settle_counters();
    bht_config quiet = env.active.copy();
    quiet.link_enable = '0;
    env.commit(quiet);
    env.wait_cycles(env.latency + 4 * PeriodCycles);
  endtask

  task check_counter(bit [15:0] addr, int expected, string what);
    bht_apb_item item = new();
    item.addr = addr;
    env.apb_do(item);
    if (!item.exact) env.fail($sformatf("%s read while the model cannot predict it", what));
    if (item.rdata != expected)
      env.fail($sformatf("%s reads %0d, the case expects %0d", what, item.rdata, expected));
    $display("%s: %s reads %0d, model %0d, case %0d", name, what, item.rdata, item.expected_rdata,
             expected);
  endtask

  function void skip(string why);
    $display("%s: skipped, %s", name, why);
    $display("TEST SKIPPED");
    $finish;
  endfunction

  virtual task run();
  endtask
endclass

// vertex cases of the specification, one event each
class bht_vertex_cases_test extends bht_bench_test;
  int expected_vertex[$];

  function new(bht_env env);
    super.new(env, "vertex_cases");
  endfunction

  function bht_bench_cand cand(int sector, int row, int col, int bin, int layers = 'h7F);
    bht_bench_cand value = new(sector, row, col, 8 * bin - 1020);
    value.layers = layers;
    return value;
  endfunction

  function void add(string name, bht_config c, bht_bench_cand cands[$], int vertex);
    add_case(name, c, cands);
    expected_vertex.push_back(vertex);
  endfunction

  task run();
    longint first;
    bht_config base, narrow, silent, full;
    bht_bench_cand cands[$];
    int rejects = 0;
    if (!env.vertex_en) skip("this build has no vertex histogrammer (VertexEnable = 0)");

    // the weight index of column c is |2c - 31|
    base = bench_config();
    base.vertex_weight[1] = 100;
    base.vertex_weight[3] = 60;
    base.vertex_weight[5] = 40;
    base.vertex_weight[7] = 20;
    base.vertex_weight[9] = 219;
    base.vertex_weight[11] = 221;
    base.vertex_weight[15] = 1;
    base.vertex_weight[31] = 9;
    base.vertex_window = 4;
    narrow = base.copy();
    narrow.vertex_window = 0;
    silent = base.copy();
    silent.vertex_weight[31] = 0;
    full = base.copy();
    full.peak_threshold = 2;
    full.min_layers = 2;
    full.eta_boundary[1] = -160;
    full.eta_boundary[2] = 100;
    full.eta_boundary[3] = 300;
    foreach (full.vertex_weight[i]) full.vertex_weight[i] = 255;
    bench_start(first, base);

    // equal window sums around bins 60 and 170, the lower wins
    cands = '{cand(2, 1, 16, 60), cand(2, 3, 16, 60), cand(3, 1, 16, 170), cand(3, 3, 16, 170)};
    add("window-sum tie", base, cands, 59);

    // bins 0 and 1 give equal sums at 0 and 1, so the vertex is bin 0
    cands = '{cand(2, 1, 16, 0), cand(2, 3, 16, 0), cand(2, 5, 16, 1), cand(3, 1, 19, 200)};
    add("vertex at bin 0", base, cands, 0);

    // the window sum of bin 254 is never below that of 255, so bin 255 reads as 254
    cands = '{cand(2, 1, 16, 255), cand(2, 3, 16, 255), cand(2, 5, 16, 255), cand(3, 1, 16, 100)};
    add("vertex at bin 255", base, cands, 254);

    // tracks at exactly the window from the vertex bin and one past it
    cands = '{cand(2, 1, 16, 100), cand(2, 3, 16, 100), cand(2, 5, 16, 100), cand(2, 7, 16, 101),
              cand(3, 1, 23, 96), cand(3, 3, 23, 104), cand(3, 5, 23, 95), cand(3, 7, 23, 105)};
    add("tracks at the window edge, window 4", base, cands, 100);
    add("tracks at the window edge, window 0", narrow, cands, 100);

    // candidates 0 to 3 of sector 2 share a merger read group and one bin, total weight 220
    cands = '{cand(2, 1, 16, 80), cand(2, 3, 17, 80), cand(2, 5, 18, 80), cand(2, 7, 19, 80),
              cand(3, 1, 20, 180)};
    add("four tracks of one read group in one bin against 219", base, cands, 79);
    cands = '{cand(2, 1, 16, 80), cand(2, 3, 17, 80), cand(2, 5, 18, 80), cand(2, 7, 19, 80),
              cand(3, 1, 21, 180)};
    add("four tracks of one read group in one bin against 221", base, cands, 179);

    // a four-layer candidate fails min_layers, so no track is kept
    cands = '{cand(2, 1, 16, 120, 'h0F)};
    add("no kept track", base, cands, 0);
    rejects++;
    cands.delete();
    add("empty event", base, cands, 0);

    // columns 0 and 31 take the last weight
    cands = '{cand(3, 1, 0, 140), cand(3, 3, 0, 140), cand(3, 5, 0, 140), cand(3, 7, 31, 150),
              cand(3, 9, 31, 150)};
    add("weight index saturated", base, cands, 139);
    add("weight index saturated, weight 0", silent, cands, 0);

    // 128 two-layer tracks in bin 115 with weight 255
    cands.delete();
    for (int e = 0; e < NumEtaSectors; e++) begin
      for (int p = 0; p < NumPhiSectors; p++) begin
        for (int n = 0; n < NumCands; n++) begin
          bht_bench_cand value = cand(2 * e + p, 1 + 2 * (n % 8), n < 8 ? 9 : 13, 115, 'h09);
          value.slope = 256 * e - 256;
          cands.push_back(value);
        end
      end
    end
    add("128 tracks in one bin", full, cands, 114);

    run_cases(first);

    foreach (cases[i]) begin
      bht_out_event out = output_of(cases[i].id);
      int vertex, largest, kept = 0;
      vertex = check_vertex(out, case_configs[i], case_names[i], largest);
      if (out == null) continue;
      foreach (case_cands[i][n]) begin
        bht_bench_cand value = case_cands[i][n];
        bit kept_expected = popcount(value.layers) >= case_configs[i].min_layers;
        if ((track_of(out, value) != null) != kept_expected)
          env.fail($sformatf("%s: candidate in sector %0d row %0d %s", case_names[i],
                             value.sector, value.row, kept_expected ? "missing" : "kept"));
        if (kept_expected) kept++;
      end
      if (out.tracks.size() != kept)
        env.fail($sformatf("%s: %0d tracks, expected %0d", case_names[i], out.tracks.size(), kept));
      if (vertex != expected_vertex[i])
        env.fail($sformatf("%s: vertex bin %0d, the case expects %0d", case_names[i], vertex,
                           expected_vertex[i]));
      $display("vertex_cases: %s, %0d tracks, tagged %0d, vertex bin %0d, largest bin value %0d",
               case_names[i], out.tracks.size(), out.vertex_tagged, out.vertex_bin, largest);
      if (out.tracks.size() == MaxTracks)
        $display(
            "vertex_cases: %0d tracks of weight 255 give the largest value a bin can reach, %0d, so the saturation at 65535 cannot be reached at the ports",
            MaxTracks, largest);
    end
    settle_counters();
    check_counter(AddrFitRejectCount, rejects, "fit rejects");
  endtask
endclass

// vertex window and weights committed under traffic
class bht_vertex_config_test extends bht_bench_test;
  function new(bht_env env);
    super.new(env, "vertex_config");
  endfunction

  function bht_bench_cand at_bin(int sector, int row, int col, int bin);
    bht_bench_cand value = new(sector, row, col, 8 * bin - 1020);
    return value;
  endfunction

  task run();
    longint first;
    bht_config c;
    bht_config history[$];
    longint commit_done[$];
    bht_bench_cand cands[$];
    int events = 48;
    int changes = 0;
    int flagged[int];
    if (!env.vertex_en) skip("this build has no vertex histogrammer (VertexEnable = 0)");
    c = bench_config();
    bench_start(first, c);
    history.push_back(c.copy());
    commit_done.push_back(0);

    // two clusters and satellites on both sides of the first
    for (int i = 0; i < events; i++) begin
      bht_event ev = env.gen.new_event();
      cands = '{at_bin(2, 1, 16, 60), at_bin(2, 3, 17, 60), at_bin(3, 1, 18, 190),
                at_bin(3, 3, 19, 190), at_bin(2, 5, 23, 62), at_bin(2, 7, 23, 64),
                at_bin(2, 9, 23, 67), at_bin(2, 11, 8, 57), at_bin(2, 13, 8, 53)};
      foreach (cands[n]) add_cand(ev, cands[n]);
      ev.finalize();
      env.send(first + PeriodCycles * i, ev);
      cases.push_back(ev);
    end

    // commits at random phases, some in consecutive periods
    for (int k = 1; k < events - 2; k++) begin
      longint done;
      if ($urandom % 3 == 0) continue;
      env.wait_until(first + PeriodCycles * k + urange(1, 20));
      c = env.active.copy();
      c.vertex_window = urange(0, 12);
      foreach (c.vertex_weight[i]) if (i % 2 == 1 && i < 16) c.vertex_weight[i] = urange(0, 255);
      commit_changes(c, done);
      history.push_back(c.copy());
      commit_done.push_back(done);
      changes++;
    end
    env.drain();

    foreach (cases[i]) begin
      longint t0 = first + PeriodCycles * i;
      int index = 0;
      int vertex, largest;
      bht_out_event out = output_of(cases[i].id);
      foreach (commit_done[n]) if (commit_done[n] < t0) index = n;
      vertex = check_vertex(out, history[index], $sformatf("event %0d", i), largest);
      flagged[index] = 1;
      if (out != null && out.tracks.size() != cands.size())
        env.fail($sformatf("event %0d: %0d tracks, expected %0d", i, out.tracks.size(),
                           cands.size()));
    end
    $display("vertex_config: %0d events, %0d commits under traffic, %0d settings seen by events",
             events, changes, flagged.size());
  endtask
endclass

// residual cut of the estimator and the residual reference
class bht_fit_residual_cut_test extends bht_bench_test;
  function new(bht_env env);
    super.new(env, "fit_residual_cut");
  endfunction

  // every layer in use holds the same residual
  function bht_bench_cand flat(int row, int value);
    bht_bench_cand cand = new(2, row);
    foreach (cand.residual[l]) cand.residual[l] = value;
    return cand;
  endfunction

  task check_fits(int index, ref int rejects);
    bht_out_event out = output_of(cases[index].id);
    int fitted = 0;
    if (out == null) begin
      env.fail($sformatf("%s: no output", case_names[index]));
      return;
    end
    foreach (case_cands[index][n]) begin
      bht_bench_cand cand = case_cands[index][n];
      bht_out_track track = track_of(out, cand);
      if (!cand.fit.fitted) begin
        rejects++;
        if (track != null)
          env.fail($sformatf("%s: %s left the block, expected a fit reject", case_names[index],
                             cand.name));
        continue;
      end
      fitted++;
      if (track == null) begin
        env.fail($sformatf("%s: %s missing", case_names[index], cand.name));
        continue;
      end
      if (track.mask != cand.fit.mask || track.quality != cand.fit.quality ||
          track.phi0 != (cand.fit.phi0 & 16383))
        env.fail($sformatf(
                 "%s: %s has mask %07b quality %0d phi0 %0d, expected %07b, %0d and %0d",
                 case_names[index],
                 cand.name,
                 track.mask,
                 track.quality,
                 track.phi0,
                 cand.fit.mask,
                 cand.fit.quality,
                 cand.fit.phi0 & 16383
                 ));
      else
        $display("%s: %s: first estimate %0d to %0d, mask %07b, quality %0d, chi2 %0d",
                 case_names[index], cand.name, cand.fit.first[0], cand.fit.first[NumLayers-1],
                 track.mask, track.quality, cand.fit.chi2);
    end
    if (out.tracks.size() != fitted)
      env.fail($sformatf("%s: %0d tracks, expected %0d", case_names[index], out.tracks.size(),
                         fitted));
  endtask

  task run();
    longint first;
    bht_config c, tight;
    bht_bench_cand cands[$];
    bht_bench_cand cand;
    int cut, rejects = 0;
    if (!env.estimator_en) skip("this build has no track estimator (EstimatorEnable = 0)");
    c = bench_config();

    // six layers at 0 and one at 576: that layer misses the first estimate by exactly the cut
    cand = flat(7, 0);
    cand.residual[4] = 576;
    cand.name = "one layer exactly at the cut";
    cand.predict(c);
    cut = 576 - int'(cand.fit.first[4]);
    c.residual_cut = cut;
    tight = c.copy();
    tight.residual_cut = cut - 1;
    bench_start(first, c);
    cands.push_back(cand);

    // alternating residuals of 1024: the line through layers 0 and 6 leaves the odd layers 2048
    // out, and the four even layers are too few
    cand = flat(1, 0);
    foreach (cand.residual[l]) cand.residual[l] = (l % 2) ? -1024 : 1024;
    cand.name = "odd single-stub layers beyond the cut";
    cands.push_back(cand);

    // two stubs in every layer leave no single-stub layer, so the first estimate is 0
    cand = flat(3, 640);
    cand.second_layers = 'h7F;
    foreach (cand.second_residual[l]) cand.second_residual[l] = -640;
    cand.name = "two stubs per layer, all outside the cut";
    cands.push_back(cand);

    // two layers far out are dropped, five remain
    cand = flat(5, 0);
    cand.residual[1] = 1024;
    cand.residual[5] = 1024;
    cand.name = "two layers dropped";
    cands.push_back(cand);

    // a noise stub at the bin centre next to the true stub of a track offset by 640; the first
    // estimate follows the track, so the true stub is kept and the chi-square stays at zero
    cand = flat(9, 640);
    cand.second_layers = 'h08;
    cand.second_residual[3] = 0;
    cand.name = "noise stub at the bin centre beside a true stub";
    cands.push_back(cand);

    // one layer 704 out, beyond the cut
    cand = flat(11, 0);
    cand.residual[2] = 704;
    cand.name = "one layer beyond the cut";
    cands.push_back(cand);

    foreach (cands[n]) cands[n].predict(c);
    add_case($sformatf("residual cut %0d", cut), c, cands);
    cands.delete();
    foreach (case_cands[0][n]) begin
      bht_bench_cand copy = new(2, case_cands[0][n].row);
      copy.residual = case_cands[0][n].residual;
      copy.second_layers = case_cands[0][n].second_layers;
      copy.second_residual = case_cands[0][n].second_residual;
      copy.name = case_cands[0][n].name;
      copy.predict(tight);
      cands.push_back(copy);
    end
    add_case($sformatf("residual cut %0d", cut - 1), tight, cands);

    foreach (case_cands[i]) begin
      foreach (case_cands[i][n])
        $display("%s: %s fitted %0d mask %07b quality %0d", case_names[i],
                 case_cands[i][n].name, case_cands[i][n].fit.fitted, case_cands[i][n].fit.mask,
                 case_cands[i][n].fit.quality);
    end
    run_cases(first);
    foreach (cases[i]) check_fits(i, rejects);
    settle_counters();
    check_counter(AddrFitRejectCount, rejects, "fit rejects");
  endtask
endclass

// chi-square cut and quality grading of the estimator
class bht_fit_chi2_test extends bht_fit_residual_cut_test;
  function new(bht_env env);
    super.new(env);
    name = "fit_chi2";
  endfunction

  function bht_bench_cand zigzag(int row, int size);
    bht_bench_cand cand = flat(row, 0);
    foreach (cand.residual[l]) cand.residual[l] = (l % 2) ? -size : size;
    cand.name = $sformatf("alternating residuals of %0d", size);
    return cand;
  endfunction

  task run();
    longint first;
    bht_config c, open;
    bht_bench_cand cands[$];
    longint chi2[4];
    int cut = -1, rejects = 0;
    if (!env.estimator_en) skip("this build has no track estimator (EstimatorEnable = 0)");
    c = bench_config();
    for (int n = 0; n < 4; n++) begin
      cands.push_back(zigzag(1 + 2 * n, 64 * (n + 1)));
      cands[n].predict(c);
      chi2[n] = cands[n].fit.chi2;
    end

    // the third candidate sits exactly on the cut, the fourth just beyond, and the first two on
    // either side of the first quality step
    if (chi2[0] <= (chi2[2] >> 2) && (chi2[2] >> 2) < chi2[1] && chi2[1] <= (chi2[2] >> 1) &&
        chi2[2] < chi2[3])
      cut = int'(chi2[2]);
    if (cut < 0)
      $fatal(1, "fit_chi2: chi-squares %0d %0d %0d %0d leave no cut for the case", chi2[0], chi2[1],
             chi2[2], chi2[3]);
    c.chi2_cut = cut;
    bench_start(first, c);
    foreach (cands[n]) cands[n].predict(c);
    add_case($sformatf("chi-square cut %0d", cut), c, cands);

    // a chi-square that saturates at 4095 passes the largest cut at the lowest grade
    open = c.copy();
    open.chi2_cut = 4095;
    cands = '{zigzag(1, 1024), zigzag(3, 256), zigzag(5, 64)};
    foreach (cands[n]) cands[n].predict(open);
    add_case("chi-square cut 4095", open, cands);

    foreach (case_cands[i]) begin
      foreach (case_cands[i][n])
        $display("%s: %s chi2 %0d fitted %0d quality %0d", case_names[i], case_cands[i][n].name,
                 case_cands[i][n].fit.chi2, case_cands[i][n].fit.fitted,
                 case_cands[i][n].fit.quality);
    end
    run_cases(first);
    foreach (cases[i]) check_fits(i, rejects);
    settle_counters();
    check_counter(AddrFitRejectCount, rejects, "fit rejects");
  endtask
endclass
// the first estimate on the line through the innermost and outermost single-stub layers alone
class bht_end_line_engine extends bht_model_engine;
  function new(bit estimator, bit vertex);
    super.new(estimator, vertex);
  endfunction

  virtual function void first_estimate(int cand, output longint estimate[7],
                                       input int residual_cut = 4095);
    int inner = -1;
    int outer = -1;
    for (int l = 0; l < NumLayers; l++) begin
      if (kept_n[cand][l] != 1) continue;
      if (inner < 0) inner = l;
      outer = l;
    end
    if (outer > inner) line_estimate(cand, inner, outer, estimate);
    else super.first_estimate(cand, estimate, residual_cut);
  endfunction
endclass

// the first estimate as it was before the cost rule: of lines A, B and C the one whose selection
// keeps the most layers. For every candidate with one stub in each of the seven layers it
// records the line taken and how far each end stub lies from the line through the other six
// (line B for layer 0, line C for layer 6).
class bht_count_rule_engine extends bht_model_engine;
  int taken[$];
  longint inner_gap[$];
  longint outer_gap[$];

  function new(bit estimator, bit vertex);
    super.new(estimator, vertex);
  endfunction

  function void clear();
    taken.delete();
    inner_gap.delete();
    outer_gap.delete();
  endfunction

  virtual function void first_estimate(int cand, output longint estimate[7],
                                       input int residual_cut = 4095);
    int single[$];
    int inner[3];
    int outer[3];
    int choice[7];
    int most = -1;
    int line = 0;
    longint trial[3][7];
    for (int l = 0; l < NumLayers; l++) if (kept_n[cand][l] == 1) single.push_back(l);
    if (single.size() < 3) begin
      super.first_estimate(cand, estimate, residual_cut);
      return;
    end
    inner = '{single[0], single[1], single[0]};
    outer = '{single[$], single[$], single[$-1]};
    for (int n = 0; n < 3; n++) begin
      int kept_layers;
      line_estimate(cand, inner[n], outer[n], trial[n]);
      kept_layers = popcount(select_stubs(cand, trial[n], residual_cut, choice));
      if (kept_layers > most) begin
        most = kept_layers;
        line = n;
      end
    end
    estimate = trial[line];
    if (single.size() == NumLayers) begin
      taken.push_back(line);
      inner_gap.push_back(abs_long(kept_y[cand][0][0] - trial[1][0]));
      outer_gap.push_back(abs_long(kept_y[cand][NumLayers-1][0] - trial[2][NumLayers-1]));
    end
  endfunction

  // a recorded candidate took a line through the stub of the end layer
  function bit through_end(int layer);
    foreach (taken[i]) if (taken[i] != (layer == 0 ? 1 : 2)) return 1'b1;
    return 1'b0;
  endfunction
endclass

// a track without its stub in layer 0 (or 6) and a noise stub alone in that layer, in the
// candidate's bin but beyond the residual cut from the track. The line through the end layers
// would run through the noise stub and lose true layers, so each layout is also run with that
// line alone and kept only when it loses the track's true stubs there.
class bht_fit_noise_end_test extends bht_layout_test;
  bht_model_trial end_line;

  function new(bht_env env);
    super.new(env, "fit_noise_end");
  endfunction

  function int end_layer(int index);
    return index % 2 ? NumLayers - 1 : 0;
  endfunction

  function bht_event draw(output string note);
    bht_event ev = new();
    bht_track_truth track;
    bht_stub noise;
    int layer = end_layer(events.size());
    real offset = uniform(64.0, 240.0) * (urange(0, 1) == 1 ? 1.0 : -1.0);
    track = env.gen.track_at((urange(0, 1) == 1 ? 12288.0 : 4096.0) + uniform(-600.0, 600.0),
                             (urange(0, 1) == 1 ? 0.5 : -0.5) + uniform(-0.12, 0.12),
                             uniform(-40.0, 40.0), uniform(-16.0, 16.0));
    track.index = 0;
    ev.tracks.push_back(track);
    for (int l = 0; l < NumLayers; l++) begin
      bht_stub stub;
      if (l == layer) continue;
      stub = env.detector.make_stub(l, track.phi0, track.qpt_value, track.z0, track.tanl,
                                    env.gen.bend_noise);
      if (stub == null) return null;
      stub.track = 0;
      ev.link_stubs[stub.link].push_back(stub);
    end

    // the noise stub lies on the track moved by the offset in phi
    noise = env.detector.make_stub(layer, track.phi0 + offset, track.qpt_value, track.z0,
                                   track.tanl, env.gen.bend_noise);
    if (noise == null) return null;
    ev.link_stubs[noise.link].push_back(noise);
    env.gen.shuffle_links(ev);
    ev.finalize();
    note = $sformatf("noise stub in layer %0d, %0.0f phi units off the track", layer, offset);
    return ev;
  endfunction

  // the one kept track holds every true stub and nothing else
  function string true_fit(bht_event ev, bht_model_event result, int layer);
    int kept = 0;
    string verdict = "";
    foreach (result.fitted[i]) begin
      bht_model_track_t track = result.fitted[i];
      if (result.fate[i] != BhtModelKept) continue;
      kept++;
      if (track.mask != ('h7F & ~(1 << layer)) || stubs_of(ev, track, 0) != track.mask)
        verdict = $sformatf("kept fit with mask %07b, true stubs in %07b", track.mask,
                            stubs_of(ev, track, 0));
    end
    if (kept != 1) return $sformatf("%0d kept fits", kept);
    return verdict;
  endfunction

  function string judge(bht_event ev, bht_model_event result);
    int layer = -1;
    string verdict;
    foreach (ev.slots[l, k]) if (ev.slots[l][k] != null && ev.slots[l][k].track < 0) layer = ev.slots[l][k].layer;
    verdict = true_fit(ev, result, layer);
    if (verdict != "") return verdict;
    if (true_fit(ev, end_line.run(ev), layer) == "") return "the line through the end layers keeps the true stubs too";
    return "";
  endfunction

  task run();
    bht_model_engine engine;
    bht_end_line_engine ends;
    bht_count_rule_engine counts;
    bht_model_trial count_rule;
    int lost = 0;
    if (!env.estimator_en) begin
      $display("%s: skipped, this build has no track estimator (EstimatorEnable = 0)", name);
      $display("TEST SKIPPED");
      $finish;
    end
    engine = new(env.estimator_en, env.vertex_en);
    ends = new(env.estimator_en, env.vertex_en);
    counts = new(env.estimator_en, env.vertex_en);
    c = env.detector.cfg.copy();
    trial = new(env.detector, c, engine);
    end_line = new(env.detector, c, ends);
    count_rule = new(env.detector, c, counts);
    send_layouts();
    foreach (events[i]) begin
      bht_out_event out = output_of(events[i].id);
      check_model(i);
      check_truth(i, '{1});
      if (out != null && out.tracks.size() == 1 &&
          out.tracks[0].mask != ('h7F & ~(1 << end_layer(i))))
        env.fail($sformatf("%s, event %0d: mask %07b", notes[i], events[i].id, out.tracks[0].mask));
      counts.clear();
      void'(count_rule.run(events[i]));
      if (counts.through_end(end_layer(i))) lost++;
    end
    $display("%s: %0d events, %0d of them lost by the count rule", name, events.size(), lost);
  endtask
endclass
// a track without its stub in layer 0 (or 6) and a noise stub alone in that layer of the same
// bin, beyond the residual cut from the track but near enough that the count rule took a line
// through it (row W1 of the design review). Layouts are chosen with the count rule only, so the
// outcome is left to the model and the truth: the track must leave once, without the noise
// layer and at quality 6.
class bht_fit_noise_tie_test extends bht_layout_test;
  localparam int TieQuality = 6;
  bht_count_rule_engine counts;

  function new(bht_env env);
    super.new(env, "fit_noise_tie");
    layouts = 8;
  endfunction

  function int end_layer(int index);
    return index % 2 ? NumLayers - 1 : 0;
  endfunction

  // the count rule ties or wins up to 1,366 residual units (85.4 phi units) from the track in
  // layer 0 and up to 1,902 (118.9) in layer 6, from just past the cut of 1,024 (64)
  function bht_event draw(output string note);
    bht_event ev = new();
    bht_track_truth track;
    bht_stub noise;
    int layer = end_layer(events.size());
    real offset = uniform(64.0, layer == 0 ? 86.0 : 119.0) * (urange(0, 1) == 1 ? 1.0 : -1.0);
    counts.clear();
    track = env.gen.track_at((urange(0, 1) == 1 ? 12288.0 : 4096.0) + uniform(-600.0, 600.0),
                             (urange(0, 1) == 1 ? 0.5 : -0.5) + uniform(-0.12, 0.12),
                             uniform(-40.0, 40.0), uniform(-16.0, 16.0));
    track.index = 0;
    ev.tracks.push_back(track);
    for (int l = 0; l < NumLayers; l++) begin
      bht_stub stub;
      if (l == layer) continue;
      stub = env.detector.make_stub(l, track.phi0, track.qpt_value, track.z0, track.tanl,
                                    env.gen.bend_noise);
      if (stub == null) return null;
      stub.track = 0;
      ev.link_stubs[stub.link].push_back(stub);
    end
    noise = env.detector.make_stub(layer, track.phi0 + offset, track.qpt_value, track.z0,
                                   track.tanl, env.gen.bend_noise);
    if (noise == null) return null;
    ev.link_stubs[noise.link].push_back(noise);
    env.gen.shuffle_links(ev);
    ev.finalize();
    note = $sformatf("noise stub in layer %0d, %0.1f phi units off the track", layer, offset);
    return ev;
  endfunction

  // judged on the count rule's run of the layout alone
  function string judge(bht_event ev, bht_model_event result);
    int layer = -1;
    foreach (ev.slots[l, k])
    if (ev.slots[l][k] != null && ev.slots[l][k].track < 0) layer = ev.slots[l][k].layer;
    if (counts.taken.size() == 0) return "no candidate with one stub in every layer";
    foreach (counts.taken[i]) begin
      longint gap = layer == 0 ? counts.inner_gap[i] : counts.outer_gap[i];
      if (gap <= c.residual_cut) return "the noise stub within the cut of the track";
    end
    if (!counts.through_end(layer)) return "the count rule takes the true line";
    return "";
  endfunction

  task run();
    if (!env.estimator_en) begin
      $display("%s: skipped, this build has no track estimator (EstimatorEnable = 0)", name);
      $display("TEST SKIPPED");
      $finish;
    end
    counts = new(env.estimator_en, env.vertex_en);
    c = env.detector.cfg.copy();
    c.residual_cut = 1024;
    c.chi2_cut = 2047;
    trial = new(env.detector, c, counts);
    send_layouts();
    foreach (events[i]) begin
      bht_out_event out = output_of(events[i].id);
      int want = 'h7F & ~(1 << end_layer(i));
      check_truth(i, '{1});
      if (out == null) continue;
      if (out.tracks.size() != 1) begin
        env.fail($sformatf("%s, event %0d: %0d tracks, expected 1", notes[i], events[i].id,
                           out.tracks.size()));
        continue;
      end
      if (out.tracks[0].mask != want || out.tracks[0].quality != TieQuality)
        env.fail($sformatf("%s, event %0d: mask %07b quality %0d, expected %07b and %0d", notes[i],
                           events[i].id, out.tracks[0].mask, out.tracks[0].quality, want,
                           TieQuality));
      else
        $display("%s: %s, event %0d: mask %07b quality %0d", name, notes[i], events[i].id,
                 out.tracks[0].mask, out.tracks[0].quality);
    end
    $display("%s: %0d events", name, events.size());
  endtask
endclass

// single stubs at the extreme residuals of one bin, 2047 in layer 0 and -2048 in layer 6 (row V4
// of the design review). The floor of the slope product puts line A's estimate of layer 6 at
// -2050, two from its own stub, so a residual cut of 0 or 1 drops layer 6. With K = 0 every
// residual is a multiple of 16, so K is 4096, every stub votes in column 16 alone, P equals the
// module radius, and each layer's radius is chosen to reach its residuals.
class bht_fit_short_cut_test extends bht_bench_test;
  localparam int Column = 16;
  localparam int Sector = 2;
  localparam int ZStub = -100;
  localparam int Cuts = 4;
  localparam int Cands = 3;

  // line A through the two end stubs, worked from the specification; the stubs of layers 1 to
  // 5 lie on it
  int line_a[NumLayers] = '{2047, 1581, 1022, 371, -374, -1212, -2050};
  int end_stub[NumLayers] = '{2047, 1581, 1022, 371, -374, -1212, -2048};

  // candidates by row: two stubs in layers 1 to 5, the same without layer 3, one stub in every
  // layer; the second stub of a layer lies 1024 from the line
  int rows[Cands] = '{3, 7, 11};
  int layers[Cands] = '{'h7F, 'h77, 'h7F};
  int doubled[Cands] = '{'h3E, 'h36, 'h00};
  string cand_names[Cands] = '{"two stubs in layers 1 to 5", "two stubs in layers 1, 2, 4 and 5",
                               "one stub in every layer"};

  // hand-worked masks at cuts 0 and 1 and at cuts 2 and 3, 0 for a fit reject (5 layers against
  // a min_layers of 6). Line A is used throughout. With one stub in every layer the costs of
  // lines A, B and C are 1, 3 and 4 at cut 0 and 2, 4 and 5 at cut 1.
  int tight_mask[Cands] = '{'h3F, 0, 'h3F};
  int open_mask[Cands] = '{'h7F, 'h77, 'h7F};

  // a = 2977 and b = -2384 or -2383 for every fitted case, with chi2 0
  localparam int Phi0Offset = (2048 + 2977) >>> 4;
  localparam int Qpt = 8 * (2 * Column - 31) - 19;

  function new(bht_env env);
    super.new(env, "fit_short_cut");
  endfunction

  // P = r at K = 4096 and column 16, so a radius with r + y a multiple of 64 reaches residual y
  function int radius_of(int layer);
    int offset = (-end_stub[layer] - SpecLayerRadius[layer]) % 64;
    return SpecLayerRadius[layer] + (offset < 0 ? offset + 64 : offset);
  endfunction

  function word_t short_entry(int layer);
    word_t value = '0;
    value[63] = 1'b1;
    value[62:60] = 3'(layer);
    value[59:48] = 12'(radius_of(layer));
    value[33:26] = 8'd64;
    value[25:12] = 14'(ZStub);
    value[11:6] = 6'd8;
    value[5:0] = 6'd16;
    return value;
  endfunction

  // module m of every link is layer m
  task short_start(output longint first, input bht_config c);
    env.wait_until(env.reset_to[0] + 3);
    for (int link = 0; link < NumLinks; link++) begin
      for (int l = 0; l < NumLayers; l++) begin
        word_t entry = short_entry(l);
        bit [15:0] addr = 16'(AddrLutBase + AddrLutPairStride * (link / 2) + 8 * (128 * (link % 2) + l));
        env.post_write(addr, entry[31:0]);
        env.post_write(addr + 4, entry[63:32]);
      end
    end
    env.apb_drain();
    env.commit(c);
    first = env.lock_at(env.next_start()) + PeriodCycles;
  endtask

  // phi0 = 64 s - 65536 - r for strip s, so the strip below puts the stub on the row and residual
  function void short_stub(bht_event ev, int layer, int row, int residual, int track);
    bht_stub stub = new();
    int sum = residual + radius_of(layer);
    int start = $urandom % NumLinks;
    int link = -1;
    if (sum % 64 != 0) $fatal(1, "short stub: residual %0d not reachable in layer %0d", residual, layer);
    for (int i = 0; i < NumLinks; i++) begin
      int candidate = (start + i) % NumLinks;
      if (ev.link_stubs[candidate].size() >= StubsPerFrame) continue;
      if (link < 0 || ev.link_stubs[candidate].size() < ev.link_stubs[link].size())
        link = candidate;
    end
    stub.link = link;
    stub.module_id = layer;
    stub.layer = layer;
    stub.strip = 64 * row + 32 + floor_div(sum, 64);
    stub.column = 0;
    stub.bend = 2 * Column - 31;
    stub.track = track;
    ev.link_stubs[link].push_back(stub);
  endfunction

  function bht_event short_event();
    bht_event ev = env.gen.new_event();
    for (int k = 0; k < Cands; k++) begin
      bht_track_truth truth = new();
      truth.index = k;
      truth.qpt_value = 2 * Column - 31;
      truth.phi0 = base_phi0(k);
      truth.z0 = ZStub;
      truth.tanl = 0.0;
      ev.tracks.push_back(truth);
      for (int l = 0; l < NumLayers; l++) begin
        if (!layers[k][l]) continue;
        short_stub(ev, l, rows[k], end_stub[l], k);
        if (doubled[k][l]) short_stub(ev, l, rows[k], line_a[l] + (l < 4 ? -1024 : 1024), -1);
      end
    end
    ev.finalize();
    return ev;
  endfunction

  // phi0 of the bin centre
  function int base_phi0(int k);
    return 4096 + 256 * (rows[k] - 16) + 128;
  endfunction

  function int expected_mask(int k, int cut);
    return cut < 2 ? tight_mask[k] : open_mask[k];
  endfunction

  function string expected_text(int k, int cut);
    int mask = expected_mask(k, cut);
    if (mask == 0) return "a fit reject";
    return $sformatf("mask %07b quality %0d phi0 %0d qpt %0d", mask, popcount(mask),
                     base_phi0(k) - 128 + Phi0Offset, Qpt);
  endfunction

  // output tracks and the model's fits against the hand-worked outcome
  function void check_case(int index, int cut, ref int rejects);
    bht_out_event out = output_of(cases[index].id);
    bht_model_event predicted = env.model.event_of(cases[index].id);
    int fitted = 0;
    if (out == null || predicted == null) begin
      env.fail($sformatf("%s: no output or no model event", case_names[index]));
      return;
    end
    for (int k = 0; k < Cands; k++) begin
      int mask = expected_mask(k, cut);
      string want = expected_text(k, cut);
      string seen = "no track";
      string model_seen = "a fit reject";
      if (mask == 0) rejects++;
      else fitted++;
      foreach (out.tracks[i]) begin
        int distance = out.tracks[i].phi0 - base_phi0(k);
        if (out.tracks[i].sector != Sector || distance < -512 || distance >= 512) continue;
        seen = mask == 0 ? "a track" : $sformatf("mask %07b quality %0d phi0 %0d qpt %0d",
                                                 out.tracks[i].mask, out.tracks[i].quality,
                                                 out.tracks[i].phi0, out.tracks[i].qpt);
      end
      foreach (predicted.fitted[i])
      if (predicted.fitted[i].sector == Sector && predicted.fitted[i].cand == k)
        model_seen = $sformatf("mask %07b quality %0d phi0 %0d qpt %0d", predicted.fitted[i].mask,
                               predicted.fitted[i].quality, predicted.fitted[i].phi0 & 16383,
                               predicted.fitted[i].qpt);
      if ((mask == 0 ? seen != "no track" : seen != want))
        env.fail($sformatf("%s, %s: output has %s, the case expects %s", case_names[index],
                           cand_names[k], seen, want));
      if (model_seen != want)
        env.fail($sformatf("%s, %s: the model predicts %s, the case expects %s", case_names[index],
                           cand_names[k], model_seen, want));
      $display("%s: %s, %s: expected %s, output %s, model %s", name, case_names[index],
               cand_names[k], want, seen, model_seen);
    end
    if (out.tracks.size() != fitted)
      env.fail($sformatf("%s: %0d tracks, expected %0d", case_names[index], out.tracks.size(),
                         fitted));
  endfunction

  task run();
    longint first;
    bht_config c;
    int rejects = 0;
    if (!env.estimator_en) skip("this build has no track estimator (EstimatorEnable = 0)");
    c = bench_config();
    c.k = 4096;
    c.qpt_gain = 4096;
    c.min_layers = 6;
    for (int cut = 0; cut < Cuts; cut++) begin
      bht_config next = c.copy();
      next.residual_cut = cut;
      cases.push_back(short_event());
      case_configs.push_back(next);
      case_names.push_back($sformatf("residual cut %0d", cut));
    end
    env.model.keep_history = 1;
    short_start(first, case_configs[0]);
    run_cases(first);
    for (int cut = 0; cut < Cuts; cut++) check_case(cut, cut, rejects);
    settle_counters();
    check_counter(AddrFitRejectCount, rejects, "fit rejects");
  endtask
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
