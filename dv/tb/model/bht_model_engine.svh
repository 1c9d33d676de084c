// model arithmetic mixes int and longint on purpose, and class members defeat the usage check
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
class bht_model_engine;
  localparam int Cols = int'(bht_pkg::NumCols);
  localparam int Rows = int'(bht_pkg::NumRows);
  localparam int Cands = int'(bht_pkg::NumCands);
  localparam int Cap = int'(SpecSectorCap);
  localparam int StubSlots = int'(bht_pkg::StubsPerFrame);
  localparam int Slots = int'(bht_pkg::OutSlots);
  localparam int OutWords = int'(bht_pkg::OutFrameWords);
  localparam int VertexBins = int'(bht_pkg::NumVertexBins);
  localparam int VertexShift = $clog2(256 / VertexBins);

  bit estimator_en;
  bit vertex_en;

  int radius[7];
  longint pair_recip[7][7];
  longint det_recip[128];

  // hough bins of the sector in work
  int bin_mask[Rows*Cols];
  int bin_count[Rows*Cols];
  int touched[$];
  int peaks[$];
  bit overflow;

  // kept stubs per candidate and layer
  int kept_n[Cands][7];
  int kept_y[Cands][7][2];
  int kept_z[Cands][7][2];
  bit [8:0] kept_id[Cands][7][2];

  // fitted tracks of the event, and those that leave, in address order
  bht_model_track_t fitted[$];
  bht_model_fate_e fate[$];
  int ownership_drops;
  int duplicate_removals;
  bht_model_track_t kept[$];
  int rank_of[$];
  int vertex_bin;
  bit vertex_tagged;

  function new(bit estimator, bit vertex);
    int count;
    longint sum_r;
    longint sum_r2;
    if (VertexBins != 256 && !(ReducedSize && VertexBins == 32))
      $fatal(1, "the model knows a vertex histogram of 256 bins, or of 32 at the reduced size");
    estimator_en = estimator;
    vertex_en = vertex;
    radius = SpecLayerRadius;

    for (int i = 0; i < 7; i++) begin
      for (int j = 0; j < 7; j++) begin
        pair_recip[i][j] = j > i ? round_div(longint'(1) << 20, radius[j] - radius[i]) : 0;
      end
    end

    for (int set = 0; set < 128; set++) begin
      count  = 0;
      sum_r  = 0;
      sum_r2 = 0;
      for (int layer = 0; layer < 7; layer++) begin
        if (set[layer]) begin
          count++;
          sum_r += radius[layer];
          sum_r2 += longint'(radius[layer]) * radius[layer];
        end
      end
      det_recip[set] = count >= 2 ? round_div(longint'(1) << 40, count * sum_r2 - sum_r * sum_r) :
          0;
    end

    for (int i = 0; i < Rows * Cols; i++) begin
      bin_mask[i]  = 0;
      bin_count[i] = 0;
    end
  endfunction

  // nearest integer of num / den, halves up, for positive operands
  static function longint round_div(longint num, longint den);
    return (2 * num + den) / (2 * den);
  endfunction

  static function longint sat(longint value, int width);
    longint high;
    high = (longint'(1) << (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  static function int popcount(int mask);
    int sum;
    sum = 0;
    for (int i = 0; i < 7; i++) sum += (mask >> i) & 1;
    return sum;
  endfunction

  static function int abs_value(int value);
    return value < 0 ? -value : value;
  endfunction

  static function longint abs_long(longint value);
    return value < 0 ? -value : value;
  endfunction

  // bin of a stub in one column
  static function bit bin_at(int phi, int stub_radius, int k_field, int col, output int row,
                             output int residual);
    int product;
    int phi0;
    product = (k_field * stub_radius) >>> 12;
    phi0 = 16 * phi - product * (2 * col - (Cols - 1));
    row = (phi0 >>> 12) + Rows / 2;
    residual = (phi0 & 4095) - 2048;
    return row >= 0 && row < Rows;
  endfunction

  // entry that the lookup of a stub read, corrected, or the table's entry for an event whose
  // lookups were not seen; returns 0 for a stub dropped for an uncorrectable entry
  static function bit table_entry(bht_model_event ev, bht_model_lut lut, int link, int k,
                                  output bit [63:0] entry);
    entry = lut.entry[link/2][128*(link%2)+int'(ev.slot[link][k-1][62:56])];
    if (!ev.lookup_done[link][k-1]) return 1'b1;
    if (ev.lookup_outcome[link][k-1] == BhtModelEccUncorrectable) return 1'b0;
    entry = ev.lookup_entry[link][k-1];
    return 1'b1;
  endfunction

  // geometry lookup and bend filter, returns 0 for a dropped stub
  static function bit geometry(bit [63:0] entry, bit [63:0] word, int bend_tol, output int phi,
                               output int z, output int stub_radius, output int layer,
                               output int col_lo, output int col_hi);
    int strip;
    int column;
    int bend;
    int estimate;
    int low;
    int high;
    strip = int'(word[55:46]);
    column = int'(word[45:41]);
    bend = bht_model_cfg::sext(longint'(word[40:36]), 5);
    layer = int'(entry[62:60]);
    stub_radius = int'(entry[59:48]);
    phi = (int'(entry[47:34]) + ((strip * int'(entry[33:26])) >> 4)) & 16383;
    z = bht_model_cfg::sext(
        longint'(bht_model_cfg::sext(longint'(entry[25:12]), 14) + column * int'(entry[11:6])), 14);
    estimate = bend * bht_model_cfg::sext(longint'(entry[5:0]), 6);
    low = estimate - bend_tol + 16 * (Cols - 1);
    high = estimate + bend_tol + 16 * (Cols - 1);
    col_lo = (low + 31) >>> 5;
    if (col_lo < 0) col_lo = 0;
    col_hi = high >>> 5;
    if (col_hi > Cols - 1) col_hi = Cols - 1;
    return entry[63] && layer != 7 && col_lo <= col_hi;
  endfunction

  function void clear_bins();
    foreach (touched[i]) begin
      bin_mask[touched[i]]  = 0;
      bin_count[touched[i]] = 0;
    end
    touched.delete();
  endfunction

  function void vote(bht_model_copy_t copy, int k_field);
    int row;
    int residual;
    int index;
    for (int col = copy.col_lo; col <= copy.col_hi; col++) begin
      if (bin_at(copy.phi, copy.radius, k_field, col, row, residual)) begin
        index = Cols * row + col;
        if (bin_count[index] == 0) touched.push_back(index);
        bin_mask[index] |= 1 << copy.layer;
        if (bin_count[index] < 7) bin_count[index]++;
      end
    end
  endfunction

  function int layer_count(int row, int col);
    if (row < 0 || row >= Rows || col < 0 || col >= Cols) return 0;
    return popcount(bin_mask[Cols*row+col]);
  endfunction

  // peaks in comparator order, at most Cands kept
  function void find_peaks(int peak_threshold);
    int threshold;
    int row;
    int col;
    int count;
    int order[$];
    threshold = peak_threshold > 1 ? peak_threshold : 1;
    foreach (touched[i]) begin
      row   = touched[i] / Cols;
      col   = touched[i] % Cols;
      count = layer_count(row, col);
      if (count >= threshold && count > layer_count(
              row - 1, col - 1
          ) && count > layer_count(
              row - 1, col
          ) && count > layer_count(
              row - 1, col + 1
          ) && count > layer_count(
              row, col + 1
          ) && count >= layer_count(
              row, col - 1
          ) && count >= layer_count(
              row + 1, col - 1
          ) && count >= layer_count(
              row + 1, col
          ) && count >= layer_count(
              row + 1, col + 1
          ))
        order.push_back(Cols * row + Cols - 1 - col);
    end
    order.sort();
    overflow = order.size() > Cands;
    peaks.delete();
    foreach (order[i]) begin
      if (i < Cands)
        peaks.push_back(Cols * (order[i] / Cols) + Cols - 1 - order[i] % Cols);
    end
  endfunction

  function void associate(bht_model_copy_t copies[$], bht_model_event ev);
    int row;
    int col;
    int bin_row;
    int residual;
    int layer;
    for (int cand = 0; cand < Cands; cand++) begin
      for (int l = 0; l < 7; l++) kept_n[cand][l] = 0;
    end
    foreach (copies[i]) begin
      if (ev.status[copies[i].link] != BhtModelGood) continue;
      layer = copies[i].layer;
      foreach (peaks[cand]) begin
        row = peaks[cand] / Cols;
        col = peaks[cand] % Cols;
        if (col < copies[i].col_lo || col > copies[i].col_hi) continue;
        if (!bin_at(copies[i].phi, copies[i].radius, ev.cfg.k_field, col, bin_row, residual))
          continue;
        if (bin_row != row || kept_n[cand][layer] >= 2) continue;
        kept_y[cand][layer][kept_n[cand][layer]] = residual;
        kept_z[cand][layer][kept_n[cand][layer]] = copies[i].z;
        kept_id[cand][layer][kept_n[cand][layer]] = stub_id(copies[i].link, copies[i].slot);
        kept_n[cand][layer]++;
      end
    end
  endfunction

  static function bit [8:0] stub_id(int link, int slot);
    return {5'(link), 4'(slot)};
  endfunction

  // track from the bin centre and the line through the outer layers
  function bit line_track(bht_model_cfg cfg, int sector, int cand, inout bht_model_track_t track);
    int mask;
    int inner;
    int outer;
    longint z_inner;
    longint z_outer;
    longint tanl;
    mask = 0;
    for (int l = 0; l < 7; l++) if (kept_n[cand][l] > 0) mask |= 1 << l;
    if (mask == 0 || popcount(mask) < cfg.min_layers) return 1'b0;
    inner = -1;
    outer = 0;
    for (int l = 0; l < 7; l++) begin
      if (mask[l]) begin
        if (inner < 0) inner = l;
        outer = l;
      end
    end
    z_inner = kept_z[cand][inner][0];
    z_outer = kept_z[cand][outer][0];
    if (inner == outer) begin
      tanl = 0;
      track.z0 = int'(sat(z_inner, 11));
    end else begin
      tanl = sat(((z_outer - z_inner) * pair_recip[inner][outer]) >>> 11, 12);
      track.z0 = int'(sat(z_inner - ((radius[inner] * tanl) >>> 9), 11));
    end
    track.tanl = int'(tanl);
    track.qpt = 8 * (2 * (peaks[cand] % Cols) - (Cols - 1));
    track.phi0 = cfg.phi_origin[sector%2] + 256 * (peaks[cand] / Cols - Rows / 2) + 128;
    track.mask = mask;
    track.quality = popcount(mask);
    track.stub_id = '0;
    for (int l = 0; l < 7; l++) if (mask[l]) track.stub_id[l] = kept_id[cand][l][0];
    return 1'b1;
  endfunction

  // estimate of every layer on the line through the single stubs of layers inner and outer
  function void line_estimate(int cand, int inner, int outer, output longint estimate[7]);
    longint slope;
    slope = longint'(kept_y[cand][outer][0] - kept_y[cand][inner][0]) * pair_recip[inner][outer];
    for (int l = 0; l < 7; l++)
      estimate[l] = kept_y[cand][inner][0] + ((slope * (radius[l] - radius[inner])) >>> 20);
  endfunction

  // stub of every layer nearest the estimate, the first on a tie, and the set of layers whose
  // nearest stub lies within the residual cut
  function int select_stubs(int cand, longint estimate[7], int residual_cut, output int choice[7]);
    int set;
    longint distance;
    set = 0;
    for (int l = 0; l < 7; l++) begin
      choice[l] = 0;
      if (kept_n[cand][l] == 0) continue;
      distance = abs_long(kept_y[cand][l][0] - estimate[l]);
      if (kept_n[cand][l] == 2 && abs_long(kept_y[cand][l][1] - estimate[l]) < distance) begin
        choice[l] = 1;
        distance = abs_long(kept_y[cand][l][1] - estimate[l]);
      end
      if (distance <= residual_cut) set |= 1 << l;
    end
    return set;
  endfunction

  // sum over the stubbed layers of the nearer stub's distance to the estimate, each term clipped
  // at one past the residual cut, so that a dropped layer costs the same on every line
  function longint line_cost(int cand, longint estimate[7], int residual_cut);
    longint cost;
    longint distance;
    cost = 0;
    for (int l = 0; l < 7; l++) begin
      if (kept_n[cand][l] == 0) continue;
      distance = abs_long(kept_y[cand][l][0] - estimate[l]);
      if (kept_n[cand][l] == 2 && abs_long(kept_y[cand][l][1] - estimate[l]) < distance)
        distance = abs_long(kept_y[cand][l][1] - estimate[l]);
      cost += distance > residual_cut ? residual_cut + 1 : distance;
    end
    return cost;
  endfunction

  // first estimate per layer: the line through the innermost and outermost single-stub layers,
  // or with three or more of them the cheapest of that line and the two that swap one end for
  // the next single-stub layer
  virtual function void first_estimate(int cand, output longint estimate[7],
                                      input int residual_cut = 4095);
    int single[$];
    int inner[3];
    int outer[3];
    int lines;
    longint cost;
    longint cheapest;
    longint trial[7];
    for (int l = 0; l < 7; l++) if (kept_n[cand][l] == 1) single.push_back(l);
    if (single.size() < 2) begin
      for (int l = 0; l < 7; l++) estimate[l] = single.size() == 1 ? kept_y[cand][single[0]][0] : 0;
      return;
    end

    // lines A, B and C in the order that wins a tie
    inner[0] = single[0];
    outer[0] = single[single.size()-1];
    inner[1] = single[1];
    outer[1] = single[single.size()-1];
    inner[2] = single[0];
    outer[2] = single[single.size()-2];
    lines = single.size() >= 3 ? 3 : 1;
    cheapest = -1;
    for (int n = 0; n < lines; n++) begin
      line_estimate(cand, inner[n], outer[n], trial);
      cost = line_cost(cand, trial, residual_cut);
      if (cheapest < 0 || cost < cheapest) begin
        cheapest = cost;
        estimate = trial;
      end
    end
  endfunction

  // regression fit of the estimator
  function bit fit_track(bht_model_cfg cfg, int sector, int cand, inout bht_model_track_t track);
    longint first[7];
    int set;
    int count;
    int choice[7];
    longint y[7];
    longint z[7];
    bit [8:0] id[7];
    longint s1, s2, sy, sry, sz, srz, recip;
    longint a, b, chi, chi2, deviation;
    int quality;

    first_estimate(cand, first, cfg.residual_cut);

    // stub selection and residual cut
    set = select_stubs(cand, first, cfg.residual_cut, choice);
    for (int l = 0; l < 7; l++) begin
      if (!set[l]) continue;
      y[l] = kept_y[cand][l][choice[l]];
      z[l] = kept_z[cand][l][choice[l]];
      id[l] = kept_id[cand][l][choice[l]];
    end
    count = popcount(set);
    if (count < 2 || count < cfg.min_layers) return 1'b0;

    // sums over the selected layers
    s1  = 0;
    s2  = 0;
    sy  = 0;
    sry = 0;
    sz  = 0;
    srz = 0;
    for (int l = 0; l < 7; l++) begin
      if (!set[l]) continue;
      s1 += radius[l];
      s2 += longint'(radius[l]) * radius[l];
      sy += y[l];
      sry += radius[l] * y[l];
      sz += z[l];
      srz += radius[l] * z[l];
    end
    recip = det_recip[set];
    a = ((s2 * sy - s1 * sry) * recip) >>> 40;
    b = ((count * sry - s1 * sy) * recip) >>> 30;
    track.z0 = int'(sat(((s2 * sz - s1 * srz) * recip) >>> 40, 11));
    track.tanl = int'(sat(((count * srz - s1 * sz) * recip) >>> 31, 12));

    // chi-square and cut
    chi = 0;
    for (int l = 0; l < 7; l++) begin
      if (!set[l]) continue;
      deviation = y[l] - a - ((b * radius[l]) >>> 10);
      chi += deviation * deviation;
    end
    chi2 = chi >> 8;
    if (chi2 > 4095) chi2 = 4095;
    if (chi2 > cfg.chi2_cut) return 1'b0;

    track.qpt = int'(sat(
        8 * (2 * (peaks[cand] % Cols) - (Cols - 1)) + ((b * cfg.qpt_gain) >>> 19), 9));
    track.phi0 = cfg.phi_origin[sector%2] + 256 * (peaks[cand] / Cols - Rows / 2) +
        int'((2048 + a) >>> 4);
    quality = count;
    if (chi2 > (cfg.chi2_cut >> 2)) quality--;
    if (chi2 > (cfg.chi2_cut >> 1)) quality--;
    track.quality = quality < 0 ? 0 : quality;
    track.mask = set;
    track.stub_id = '0;
    for (int l = 0; l < 7; l++) if (set[l]) track.stub_id[l] = id[l];
    return 1'b1;
  endfunction

  static function bit owned(bht_model_cfg cfg, bht_model_track_t track);
    int eta;
    bit phi_ok;
    bit eta_ok;
    eta = track.sector / 2;
    phi_ok = track.sector % 2 == 0 ? track.phi0 < cfg.phi_boundary : track.phi0 >= cfg.phi_boundary;
    eta_ok = (eta == 0 || track.tanl >= cfg.eta_boundary[eta]) &&
             (eta == 3 || track.tanl < cfg.eta_boundary[eta+1]);
    return phi_ok && eta_ok;
  endfunction

  static function bit in_guard(bht_model_cfg cfg, bht_model_track_t track);
    int eta;
    bit phi_ok;
    bit eta_ok;
    eta = track.sector / 2;
    phi_ok = track.sector % 2 == 0 ? track.phi0 < cfg.phi_boundary + cfg.phi_margin :
        track.phi0 >= cfg.phi_boundary - cfg.phi_margin;
    eta_ok = (eta == 0 || track.tanl >= cfg.eta_boundary[eta] - cfg.eta_margin) &&
             (eta == 3 || track.tanl < cfg.eta_boundary[eta+1] + cfg.eta_margin);
    return phi_ok && eta_ok;
  endfunction

  // tracks of eta sectors at most one apart that share at least two stubs, and at least half
  // the layers of the shorter track
  static function bit duplicates(bht_model_track_t a, bht_model_track_t b);
    int shared;
    int shorter;
    if (abs_value(a.sector / 2 - b.sector / 2) > 1) return 1'b0;
    shared = 0;
    for (int l = 0; l < 7; l++) begin
      if (a.mask[l] && b.mask[l] && a.stub_id[l] == b.stub_id[l]) shared++;
    end
    shorter = popcount(a.mask) < popcount(b.mask) ? popcount(a.mask) : popcount(b.mask);
    return shared >= 2 && 2 * shared >= shorter;
  endfunction

  static function bit beats(bht_model_cfg cfg, bht_model_track_t x, bht_model_track_t y);
    bit x_owned;
    bit y_owned;
    x_owned = owned(cfg, x);
    y_owned = owned(cfg, y);
    if (x.quality != y.quality) return x.quality > y.quality;
    if (x_owned != y_owned) return x_owned;
    return 16 * x.sector + x.cand < 16 * y.sector + y.cand;
  endfunction

  // fate of every fitted track, kept tracks stay in address order; a track beaten only by
  // duplicates that are beaten themselves is kept
  function void remove_duplicates(bht_model_cfg cfg);
    bit has_duplicate[$];
    bit dominant[$];
    bit beaten;
    fate.delete();
    kept.delete();
    ownership_drops = 0;
    duplicate_removals = 0;

    // tracks that no duplicate beats
    foreach (fitted[i]) begin
      has_duplicate.push_back(1'b0);
      dominant.push_back(1'b1);
      foreach (fitted[j]) begin
        if (j == i || !duplicates(fitted[i], fitted[j])) continue;
        has_duplicate[i] = 1'b1;
        if (beats(cfg, fitted[j], fitted[i])) dominant[i] = 1'b0;
      end
    end

    foreach (fitted[i]) begin
      beaten = 1'b0;
      foreach (fitted[j]) begin
        if (j != i && dominant[j] && duplicates(fitted[i], fitted[j]) &&
            beats(cfg, fitted[j], fitted[i]))
          beaten = 1'b1;
      end
      if (!has_duplicate[i] && !in_guard(cfg, fitted[i])) begin
        fate.push_back(BhtModelOwnershipDrop);
        ownership_drops++;
      end else if (beaten) begin
        fate.push_back(BhtModelDuplicateRemoval);
        duplicate_removals++;
      end else begin
        fate.push_back(BhtModelKept);
        kept.push_back(fitted[i]);
      end
    end
  endfunction

  function void rank_kept();
    int rank;
    rank_of.delete();
    foreach (kept[i]) begin
      rank = 0;
      foreach (kept[j]) begin
        if (kept[j].quality > kept[i].quality || (kept[j].quality == kept[i].quality && j < i))
          rank++;
      end
      rank_of.push_back(rank);
    end
  endfunction

  static function int vertex_bin_of(int z0);
    return (z0 + 1024) >> 3;
  endfunction

  function void find_vertex(bht_model_cfg cfg);
    int histogram [256];
    int index;
    int best;
    int window;
    int magnitude;
    vertex_tagged = 1'b0;
    vertex_bin = 0;
    for (int bin = 0; bin < 256; bin++) histogram[bin] = 0;
    if (!vertex_en || kept.size() == 0) return;
    vertex_tagged = 1'b1;
    foreach (kept[i]) begin
      magnitude = abs_value(kept[i].qpt) >> 3;
      index = vertex_bin_of(kept[i].z0) >> VertexShift;
      histogram[index] += cfg.vertex_weight[magnitude>31?31 : magnitude];
      if (histogram[index] > 65535) histogram[index] = 65535;
    end
    best = -1;
    for (int bin = 0; bin < VertexBins; bin++) begin
      window = histogram[bin] + (bin > 0 ? histogram[bin-1] : 0) +
          (bin < VertexBins - 1 ? histogram[bin+1] : 0);
      if (window > best) begin
        best = window;
        vertex_bin = bin;
      end
    end

    // a coarse histogram reports the full-size bin at the centre of its peak bin
    vertex_bin = (vertex_bin << VertexShift) + ((1 << VertexShift) >> 1);
    foreach (kept[i])
    kept[i].primary = abs_value(vertex_bin_of(kept[i].z0) - vertex_bin) <= cfg.vertex_window;
  endfunction

  static function bit [63:0] track_word(bht_model_track_t track);
    return {
      1'b1,
      9'(track.qpt),
      14'(track.phi0),
      12'(track.tanl),
      11'(track.z0),
      7'(track.mask),
      3'(track.quality),
      track.primary,
      3'(track.sector),
      3'(track.count)
    };
  endfunction

  function void build_frames(bht_model_event ev);
    bit [63:0] header;
    bit [17:0] link_error;
    bit [31:0] crc;
    int on_link;
    for (int link = 0; link < 18; link++)
    link_error[link] = ev.status[link] != BhtModelGood && ev.status[link] != BhtModelDisabled;
    header = {
      4'hA,
      ev.event_id,
      vertex_tagged,
      8'(vertex_bin),
      ev.overflow_flag,
      ev.truncated_flag,
      ev.resync,
      link_error
    };
    for (int out = 0; out < 4; out++) begin
      ev.out_data[out][0] = header;
      for (int slot = 0; slot < Slots; slot++) ev.out_data[out][slot+1] = '0;
      on_link = 0;
      foreach (kept[i]) begin
        if (rank_of[i] % 4 == out) begin
          ev.out_data[out][rank_of[i]/4+1] = track_word(kept[i]);
          on_link++;
        end
      end
      crc = 32'hFFFF_FFFF;
      for (int w = 0; w < OutWords - 1; w++)
        crc = bht_model_crc::add_word(crc, ev.out_data[out][w]);
      ev.out_data[out][OutWords-1] = {
        4'hC, 11'h000, ev.table_error, 8'(kept.size()), 2'b00, 6'(on_link), crc
      };
    end
  endfunction

  function void run(bht_model_event ev, bht_model_lut lut);
    bht_model_cfg cfg;
    bht_model_copy_t copies[8][$];
    bht_model_copy_t copy;
    bht_model_track_t track;
    bit [63:0] word;
    bit [63:0] entry;
    int link;
    int phi;
    int z;
    int radius_value;
    int layer;
    int col_lo;
    int col_hi;
    int sector;
    bit in_phi[2];
    bit in_eta;
    bit fitted_ok;
    longint scaled_z;

    cfg = ev.cfg;
    ev.decide_status();
    for (int i = 0; i < BhtModelCounters; i++) ev.increment[i] = 0;
    for (int l = 0; l < 18; l++) begin
      if (ev.status[l] != BhtModelGood && ev.status[l] != BhtModelDisabled)
        ev.increment[5*l+int'(ev.status[l])-1]++;
    end
    ev.truncated_flag = '0;
    ev.overflow_flag  = '0;
    ev.table_drops = 0;
    ev.table_error = 1'b0;
    for (int s = 0; s < 8; s++) ev.truncated[s] = 0;

    // intake by stub cycle, then pair
    for (int k = 1; k <= StubSlots; k++) begin
      for (int member = 0; member < 2; member++) begin
        for (int pair = 0; pair < 9; pair++) begin
          link = 2 * pair + member;
          if (!ev.slot_used(link, k)) continue;
          word = ev.slot[link][k-1];
          if (!word[63]) continue;
          if (!table_entry(ev, lut, link, k, entry)) begin
            ev.table_drops++;
            ev.table_error = 1'b1;
            continue;
          end
          if (!geometry(
                  entry,
                  word,
                  cfg.bend_tol,
                  phi,
                  z,
                  radius_value,
                  layer,
                  col_lo,
                  col_hi
              )) begin
            ev.increment[106]++;
            continue;
          end

          // sector copies
          in_phi[0] = phi < cfg.phi_boundary + cfg.phi_margin;
          in_phi[1] = phi >= cfg.phi_boundary - cfg.phi_margin;
          scaled_z  = 512 * longint'(z);
          for (int eta = 0; eta < 4; eta++) begin
            in_eta = (eta == 0 ||
                      scaled_z >= longint'(cfg.eta_boundary[eta] - cfg.eta_margin) * radius_value) &&
                     (eta == 3 ||
                      scaled_z < longint'(cfg.eta_boundary[eta+1] + cfg.eta_margin) * radius_value);
            if (!in_eta) continue;
            for (int phi_sector = 0; phi_sector < 2; phi_sector++) begin
              if (!in_phi[phi_sector]) continue;
              sector = 2 * eta + phi_sector;
              if (copies[sector].size() < Cap) begin
                copy.phi = phi - cfg.phi_origin[phi_sector];
                copy.radius = radius_value;
                copy.z = z;
                copy.layer = layer;
                copy.col_lo = col_lo;
                copy.col_hi = col_hi;
                copy.link = link;
                copy.slot = k - 1;
                copies[sector].push_back(copy);
              end else begin
                ev.truncated[sector]++;
                ev.truncated_flag[sector] = 1'b1;
              end
            end
          end
        end
      end
    end

    // sectors
    fitted.delete();
    for (int s = 0; s < 8; s++) begin
      ev.increment[90+s] = ev.truncated[s];
      foreach (copies[s][i]) vote(copies[s][i], cfg.k_field);
      find_peaks(cfg.peak_threshold);
      if (overflow) begin
        ev.overflow_flag[s] = 1'b1;
        ev.increment[98+s]++;
      end
      associate(copies[s], ev);
      foreach (peaks[cand]) begin
        track.sector = s;
        track.cand = cand;
        track.count = bin_count[peaks[cand]];
        track.primary = 1'b0;
        if (estimator_en) fitted_ok = fit_track(cfg, s, cand, track);
        else fitted_ok = line_track(cfg, s, cand, track);
        if (!fitted_ok) begin
          ev.increment[107]++;
          continue;
        end
        fitted.push_back(track);
      end
      clear_bins();
    end

    // duplicates across sectors and the guard band
    remove_duplicates(cfg);
    ev.increment[108] = ownership_drops;
    ev.increment[112] = duplicate_removals;
    ev.fitted = fitted;
    ev.fate = fate;

    // ranking, vertex and frames
    rank_kept();
    find_vertex(cfg);
    ev.track_count = kept.size();
    ev.increment[109] = 1;
    ev.increment[110] = ev.resync;
    build_frames(ev);
  endfunction

endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
