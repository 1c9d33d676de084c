package est_tb_pkg;
  import bht_pkg::*;

  `include "model/bht_model.svh"

  // nominal radii, used to place stubs on a line
  localparam int Radius[NumLayers] = '{400, 600, 840, 1120, 1440, 1800, 2160};
  localparam int ResidualMin = -(1 << (ResidualWidth - 1));
  localparam int ResidualMax = (1 << (ResidualWidth - 1)) - 1;
  localparam int CutMax = (1 << 12) - 1;

  typedef struct {
    track_lane_t lane;
    bit reject;
    string label;
    assoc_cand_t cand;
    cfg_t cfg;
  } est_expect_t;

  // stub choice of one candidate under the selection rule, for every line and for the one used
  localparam int MaxLines = 3;

  typedef struct {
    int singles;
    int lines;
    int line;
    int inner;
    int outer;
    int estimate[NumLayers];
    int kept[NumLayers];
    int best[NumLayers];
    int distance[NumLayers];
    logic [NumLayers-1:0] set;
    int line_inner[MaxLines];
    int line_outer[MaxLines];
    int line_count[MaxLines];
    int line_cost[MaxLines];
    logic [NumLayers-1:0] line_set[MaxLines];
    int line_best[MaxLines][NumLayers];
  } est_choice_t;

  function automatic int clamp_residual(int value);
    if (value > ResidualMax) return ResidualMax;
    if (value < ResidualMin) return ResidualMin;
    return value;
  endfunction

  function automatic stub_id_t random_id();
    return '{link: LinkIdWidth'($urandom_range(NumLinks - 1)),
             index: SlotIndexWidth'($urandom_range(StubsPerFrame - 1))};
  endfunction

  // stubs of one layer get different ids, so the check sees which one was kept
  function automatic void put_stub(ref assoc_cand_t cand, input int layer, input int slot,
                                   input int y, input int z);
    stub_id_t id = random_id();
    if (slot == 1) begin
      while (id == cand.stubs[layer][0].id) id = random_id();
    end
    cand.stubs[layer][slot] = '{valid: 1'b1, residual: ResidualWidth'(y), z: ZWidth'(z), id: id};
  endfunction

  function automatic assoc_cand_t empty_cand(int row, int col);
    assoc_cand_t cand = '0;
    cand.bin = '{
        valid: 1'b1,
        row: RowWidth'(row),
        col: ColWidth'(col),
        mask: NumLayers'($urandom),
        count: CountWidth'($urandom)
    };
    return cand;
  endfunction

  function automatic assoc_cand_t random_bin_cand();
    return empty_cand($urandom_range(NumRows - 1), $urandom_range(NumCols - 1));
  endfunction

  // stubs on the line y = offset + slope R / 1024 and z = z0 + tanl R / 512, with noise
  function automatic assoc_cand_t line_cand(logic [NumLayers-1:0] layers, int offset, int slope,
                                            int noise, int z0, int tanl);
    assoc_cand_t cand = random_bin_cand();
    for (int layer = 0; layer < NumLayers; layer++) begin
      int y;
      int z;
      if (!layers[layer]) continue;
      y = offset + (slope * Radius[layer]) / 1024 + int'($urandom_range(2 * noise)) - noise;
      z = z0 + (tanl * Radius[layer]) / 512 + int'($urandom_range(2 * noise)) - noise;
      if (z > 8191) z = 8191;
      if (z < -8192) z = -8192;
      put_stub(cand, layer, 0, clamp_residual(y), z);
    end
    return cand;
  endfunction

  // a second stub in a layer, before or after the one it already holds
  function automatic void add_second(ref assoc_cand_t cand, input int layer, input int y,
                                     input int z, input bit first);
    assoc_stub_t held = cand.stubs[layer][0];
    if (first) begin
      put_stub(cand, layer, 0, y, z);
      while (cand.stubs[layer][0].id == held.id) cand.stubs[layer][0].id = random_id();
      cand.stubs[layer][1] = held;
    end else begin
      put_stub(cand, layer, 1, y, z);
    end
  endfunction

  function automatic assoc_cand_t random_cand(int z_span);
    assoc_cand_t cand = random_bin_cand();
    cand.bin.valid = $urandom_range(5) != 0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      int kept = $urandom_range(2);
      if ($urandom_range(3) == 0) kept = 0;
      for (int slot = 0; slot < kept; slot++) begin
        put_stub(cand, layer, slot, int'($signed(ResidualWidth'($urandom))),
                 int'($urandom_range(2 * z_span)) - z_span);
      end
    end
    return cand;
  endfunction

  // a track with a noise stub or two, the usual shape of a real candidate
  function automatic assoc_cand_t random_track_cand();
    logic [NumLayers-1:0] layers = NumLayers'($urandom);
    int noise = ($urandom_range(3) == 0) ? $urandom_range(400) : $urandom_range(40);
    assoc_cand_t cand;
    cand = line_cand(layers, int'($urandom_range(3000)) - 1500, int'($urandom_range(2400)) - 1200,
                     noise, int'($urandom_range(4000)) - 2000, int'($urandom_range(3000)) - 1500);
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (layers[layer] && $urandom_range(3) == 0) begin
        add_second(cand, layer, int'($signed(ResidualWidth'($urandom))),
                   int'($urandom_range(16383)) - 8192, $urandom_range(1) == 1);
      end
    end
    cand.bin.valid = $urandom_range(9) != 0;
    return cand;
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t cfg = CfgReset;
    cfg.k_field = KWidth'($urandom);
    cfg.min_layers = 3'($urandom_range(7));
    if ($urandom_range(2) != 0) cfg.min_layers = 3'($urandom_range(4));
    cfg.phi_origin = {PhiWidth'($urandom), PhiWidth'($urandom)};
    cfg.residual_cut = 12'($urandom);
    if ($urandom_range(1) == 0) cfg.residual_cut = 12'($urandom_range(1500, 100));
    cfg.chi2_cut = 12'($urandom);
    if ($urandom_range(3) == 0) cfg.chi2_cut = 12'(CutMax);
    cfg.qpt_gain = ($urandom_range(1) == 0) ? 16'($urandom) : CfgReset.qpt_gain;
    return cfg;
  endfunction

  // the model engine with a zero first estimate, so that with the largest cut it keeps every stub
  // of a copy that holds one stub per layer
  class est_fit_engine extends bht_model_engine;
    function new();
      super.new(1'b1, 1'b1);
    endfunction

    virtual function void first_estimate(int cand, output longint estimate[7],
                                         input int residual_cut = 4095);
      foreach (estimate[layer]) estimate[layer] = 0;
    endfunction
  endclass

  // reference arithmetic, through the model's fit and an own copy of the stub choice
  class est_model;
    static est_fit_engine engine;

    static function bht_model_engine get_engine();
      if (engine == null) engine = new();
      return engine;
    endfunction

    // staging words of a configuration, as the register map holds them
    static function bht_model_cfg model_cfg(cfg_t cfg);
      bit [31:0] word[16];
      bht_model_cfg result;
      foreach (word[n]) word[n] = '0;
      word[0][17:0] = cfg.link_enable;
      word[1] = {1'b0, cfg.min_layers, 1'b0, cfg.peak_threshold, cfg.bend_tol, cfg.k_field};
      word[2] = {4'b0, cfg.phi_margin, 2'b0, cfg.phi_boundary};
      word[3] = {2'b0, cfg.phi_origin[1], 2'b0, cfg.phi_origin[0]};
      word[4] = {4'b0, cfg.eta_boundary[1], 4'b0, cfg.eta_boundary[0]};
      word[5] = {4'b0, cfg.eta_margin, 4'b0, cfg.eta_boundary[2]};
      word[6] = {4'b0, cfg.chi2_cut, 4'b0, cfg.residual_cut};
      word[7] = {8'b0, cfg.vertex_window, cfg.qpt_gain};
      for (int i = 0; i < NumWeights; i++) word[8+i/4][8*(i%4)+:8] = cfg.vertex_weight[i];
      result = new(word);
      return result;
    endfunction

    static function int stubs_in(assoc_cand_t cand, int layer);
      return int'(cand.stubs[layer][0].valid) + int'(cand.stubs[layer][1].valid);
    endfunction

    static function void load(assoc_cand_t cand);
      bht_model_engine model = get_engine();
      model.peaks.delete();
      model.peaks.push_back(NumCols * int'(cand.bin.row) + int'(cand.bin.col));
      for (int layer = 0; layer < NumLayers; layer++) begin
        model.kept_n[0][layer] = stubs_in(cand, layer);
        for (int slot = 0; slot < StubsPerLayer; slot++) begin
          model.kept_y[0][layer][slot] = int'(cand.stubs[layer][slot].residual);
          model.kept_z[0][layer][slot] = int'(cand.stubs[layer][slot].z);
          model.kept_id[0][layer][slot] = cand.stubs[layer][slot].id;
        end
      end
    endfunction

    // Steps 1 and 2 come from choose below. The model then fits a copy of the candidate that
    // holds only the chosen stubs, one per layer, with the largest residual cut. Its first
    // estimate is zero, so every residual lies within the cut and the model keeps exactly the
    // chosen set.
    static function bit fit(assoc_cand_t cand, cfg_t cfg, int sector,
                            output bht_model_track_t track);
      est_choice_t choice = choose(cand, int'(cfg.residual_cut));
      assoc_cand_t chosen = cand;
      cfg_t open = cfg;
      bht_model_cfg model_set;
      bht_model_engine model = get_engine();
      bit fitted;
      for (int layer = 0; layer < NumLayers; layer++) begin
        chosen.stubs[layer] = '0;
        if (choice.set[layer]) chosen.stubs[layer][0] = cand.stubs[layer][choice.best[layer]];
      end
      open.residual_cut = 12'(CutMax);
      model_set = model_cfg(open);
      track = '{default: 0};
      load(chosen);
      fitted = model.fit_track(model_set, sector, 0, track);
      if (fitted && NumLayers'(track.mask) != choice.set) begin
        $fatal(1, "testbench: the model fit layers %b of the chosen set %b", track.mask,
               choice.set);
      end
      return fitted;
    endfunction

    // smallest chi2_cut that passes the candidate, which is its chi2; -1 when it never fits
    static function int chi2_of(assoc_cand_t cand, cfg_t cfg);
      bht_model_track_t track;
      cfg_t trial = cfg;
      int low = 0;
      int high = CutMax;
      trial.min_layers = '0;
      trial.chi2_cut = 12'(CutMax);
      if (!fit(cand, trial, 0, track)) return -1;
      while (low < high) begin
        int middle = (low + high) / 2;
        trial.chi2_cut = 12'(middle);
        if (fit(cand, trial, 0, track)) high = middle;
        else low = middle + 1;
      end
      return low;
    endfunction

    // estimate of every layer from the line through single layers inner and outer
    static function void line_estimate(int inner, int outer, int inner_y, int outer_y,
                                       output int estimate[NumLayers]);
      longint span = longint'(Radius[outer]) - longint'(Radius[inner]);
      longint recip = ((longint'(2) << 20) + span) / (2 * span);
      longint slope = (longint'(outer_y) - longint'(inner_y)) * recip;
      for (int layer = 0; layer < NumLayers; layer++) begin
        longint rise = slope * (longint'(Radius[layer]) - longint'(Radius[inner]));
        estimate[layer] = inner_y + int'(rise >>> 20);
      end
    endfunction

    // nearest stub per layer, the first on a tie, and the residual cut
    static function void select(assoc_cand_t cand, int residual_cut, int estimate[NumLayers],
                                output logic [NumLayers-1:0] set, output int best[NumLayers],
                                output int distance[NumLayers]);
      set = '0;
      for (int layer = 0; layer < NumLayers; layer++) begin
        best[layer] = 0;
        distance[layer] = -1;
        for (int slot = 0; slot < StubsPerLayer; slot++) begin
          int gap = int'(cand.stubs[layer][slot].residual) - estimate[layer];
          if (!cand.stubs[layer][slot].valid) continue;
          gap = gap < 0 ? -gap : gap;
          if (distance[layer] < 0 || gap < distance[layer]) begin
            best[layer] = slot;
            distance[layer] = gap;
          end
        end
        if (distance[layer] >= 0 && distance[layer] <= residual_cut) set[layer] = 1'b1;
      end
    endfunction

    // first estimate and stub choice, steps 1 and 2 of the estimator
    static function est_choice_t choose(assoc_cand_t cand, int residual_cut);
      est_choice_t choice;
      int single_y[NumLayers];
      int layers[$];
      int estimate[MaxLines][NumLayers];
      int distance[MaxLines][NumLayers];
      for (int layer = 0; layer < NumLayers; layer++) begin
        choice.kept[layer] = stubs_in(cand, layer);
        single_y[layer] = 0;
        if (choice.kept[layer] == 1) begin
          single_y[layer] = int'(cand.stubs[layer][cand.stubs[layer][0].valid ? 0 : 1].residual);
          layers.push_back(layer);
        end
      end
      choice.singles = layers.size();

      // lines A, B and C, or the one line of two single layers, or a flat estimate
      if (choice.singles >= 3) begin
        choice.lines = 3;
        choice.line_inner = '{layers[0], layers[1], layers[0]};
        choice.line_outer = '{layers[$], layers[$], layers[$-1]};
      end else begin
        choice.lines = 1;
        choice.line_inner = '{-1, -1, -1};
        choice.line_outer = '{-1, -1, -1};
        if (choice.singles > 0) begin
          choice.line_inner[0] = layers[0];
          choice.line_outer[0] = layers[$];
        end
      end
      for (int line = 0; line < choice.lines; line++) begin
        if (choice.singles >= 2) begin
          line_estimate(choice.line_inner[line], choice.line_outer[line],
                        single_y[choice.line_inner[line]], single_y[choice.line_outer[line]],
                        estimate[line]);
        end else begin
          for (int layer = 0; layer < NumLayers; layer++) begin
            estimate[line][layer] = choice.singles == 1 ? single_y[layers[0]] : 0;
          end
        end
        select(cand, residual_cut, estimate[line], choice.line_set[line], choice.line_best[line],
               distance[line]);
        choice.line_count[line] = $countones(choice.line_set[line]);
        choice.line_cost[line] = 0;
        for (int layer = 0; layer < NumLayers; layer++) begin
          if (distance[line][layer] < 0) continue;
          choice.line_cost[line] += distance[line][layer] > residual_cut ? residual_cut + 1
              : distance[line][layer];
        end
      end

      // the smallest sum of clipped distances, the earlier line on a tie
      choice.line = 0;
      for (int line = 1; line < choice.lines; line++) begin
        if (choice.line_cost[line] < choice.line_cost[choice.line]) choice.line = line;
      end
      choice.inner = choice.line_inner[choice.line];
      choice.outer = choice.line_outer[choice.line];
      choice.estimate = estimate[choice.line];
      choice.best = choice.line_best[choice.line];
      choice.distance = distance[choice.line];
      choice.set = choice.line_set[choice.line];
      return choice;
    endfunction

    static function void predict(assoc_cand_t cand, cfg_t cfg, int sector, int index,
                                 output track_lane_t lane, output bit reject);
      bht_model_track_t track;
      est_choice_t choice;
      bit fitted;
      fitted = fit(cand, cfg, sector, track);
      choice = choose(cand, int'(cfg.residual_cut));
      lane = '0;
      lane.sector = 3'(sector);
      lane.cand = 4'(index);
      reject = cand.bin.valid && !fitted;
      if (!cand.bin.valid || !fitted) return;
      lane.track = '{
          valid: 1'b1,
          qpt: QptWidth'(track.qpt),
          phi0: TrackPhiWidth'(track.phi0),
          tanl: TanlWidth'(track.tanl),
          z0: Z0Width'(track.z0),
          mask: NumLayers'(track.mask),
          quality: QualityWidth'(track.quality),
          count: cand.bin.count
      };
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (choice.set[layer]) lane.stub_id[layer] = cand.stubs[layer][choice.best[layer]].id;
      end
      if (lane.stub_id != track.stub_id) begin
        $fatal(1, "testbench: model stub ids %h and stub choice %h disagree", track.stub_id,
               lane.stub_id);
      end
    endfunction
  endclass

  // candidates of one event for the two sectors of each pipe under test
  class est_event;
    int          id;
    logic  [1:0] index;
    cfg_t        cfg;
    assoc_cand_t cands [2][2][NumCands];
    string       labels[2][2][NumCands];
    int          fill;

    function new(int number, cfg_t event_cfg);
      id = number;
      index = 2'(number % StoreSlots);
      cfg = event_cfg;
      fill = 0;
      foreach (cands[dut, side, k]) begin
        cands[dut][side][k] = '0;
        labels[dut][side][k] = "empty";
      end
    endfunction

    function bit full();
      return fill == 4 * NumCands;
    endfunction

    // slots fill side by side, then by candidate, then by pipe
    function void add(assoc_cand_t cand, string label);
      int dut = fill / (2 * NumCands);
      int k = (fill % (2 * NumCands)) / 2;
      int side = fill % 2;
      cands[dut][side][k] = cand;
      labels[dut][side][k] = label;
      fill++;
    endfunction

    function void fill_random();
      while (!full()) begin
        if ($urandom_range(1) == 0) add(random_track_cand(), "random");
        else add(random_cand(($urandom_range(3) == 0) ? 8191 : 600), "random");
      end
    endfunction
  endclass

endpackage
