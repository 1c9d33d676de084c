module tb_estimator;
  import bht_pkg::*;
  import est_tb_pkg::*;

  localparam int Watchdog = 400000;
  localparam int NumDuts = 2;
  localparam int PipeOf[NumDuts] = '{0, NumPipes - 1};

  logic clk = 1'b0;
  logic rst_ni;
  logic flush_i;
  sched_t sched_track;
  cfg_t sched_track_cfg;
  logic [NumDuts-1:0][1:0] rd_parity;
  logic [NumDuts-1:0][1:0][3:0] rd_cand;
  assoc_cand_t [NumDuts-1:0][1:0] rd_data;
  track_lane_t [NumDuts-1:0] est_track;
  logic [NumDuts-1:0] est_reject;

  bht_estimator #(
      .PipeIndex(PipeOf[0])
  ) u_first (
      .clk_i                  (clk),
      .rst_ni                 (rst_ni),
      .flush_i                (flush_i),
      .sched_track_i          (sched_track),
      .sched_track_cfg_i      (sched_track_cfg),
      .line_sector_rd_parity_o(rd_parity[0]),
      .line_sector_rd_cand_o  (rd_cand[0]),
      .sector_line_rd_data_i  (rd_data[0]),
      .line_merge_track_o     (est_track[0]),
      .line_reg_reject_o      (est_reject[0])
  );

  bht_estimator #(
      .PipeIndex(PipeOf[1])
  ) u_last (
      .clk_i                  (clk),
      .rst_ni                 (rst_ni),
      .flush_i                (flush_i),
      .sched_track_i          (sched_track),
      .sched_track_cfg_i      (sched_track_cfg),
      .line_sector_rd_parity_o(rd_parity[1]),
      .line_sector_rd_cand_o  (rd_cand[1]),
      .sector_line_rd_data_i  (rd_data[1]),
      .line_merge_track_o     (est_track[1]),
      .line_reg_reject_o      (est_reject[1])
  );

  always #5 clk = ~clk;

  // candidate-stub buffers of the two sectors of each pipe, registered read
  assoc_cand_t buffer[NumDuts*4*NumCands];

  function automatic int slot_of(int dut, int side, int parity, int cand);
    return ((dut * 2 + side) * 2 + parity) * NumCands + cand;
  endfunction

  for (genvar dut = 0; dut < NumDuts; dut++) begin : g_dut
    for (genvar side = 0; side < 2; side++) begin : g_side
      always @(posedge clk) begin
        rd_data[dut][side] <= buffer[slot_of(dut, side, rd_parity[dut][side], rd_cand[dut][side])];
      end
    end
  end

  int cycle = 0;
  int next_id = 0;
  est_event plan[$];
  int plan_start[$];
  est_expect_t expected[NumDuts][int];
  int reset_from = -1;
  int reset_to = -1;
  cfg_t held_cfg;
  int held_until = -1;

  // case counts for the summary
  int unsigned cases[string];
  bit [127:0] patterns = '0;
  int slots = 0;
  int tracks = 0;
  int rejects = 0;

  function automatic void count(string name);
    if (cases.exists(name)) cases[name]++;
    else cases[name] = 1;
  endfunction

  function automatic int last_start();
    if (plan_start.size() == 0) return cycle + 4;
    return plan_start[plan_start.size()-1];
  endfunction

  function automatic string show(track_lane_t lane);
    track_t track = lane.track;
    string ids = "";
    for (int layer = NumLayers - 1; layer >= 0; layer--) begin
      ids = {ids, $sformatf(" %0d.%0d", lane.stub_id[layer].link, lane.stub_id[layer].index)};
    end
    return $sformatf(
        "s%0d k%0d v%0d qpt %0d phi0 %0d tanl %0d z0 %0d mask %b q%0d n%0d ids%s",
        lane.sector,
        lane.cand,
        track.valid,
        int'(track.qpt),
        int'(track.phi0),
        int'(track.tanl),
        int'(track.z0),
        track.mask,
        track.quality,
        track.count,
        ids
    );
  endfunction

  function automatic string show_cand(assoc_cand_t cand);
    string text = $sformatf("bin v%0d row %0d col %0d n%0d, stubs", cand.bin.valid, cand.bin.row,
                            cand.bin.col, cand.bin.count);
    for (int layer = 0; layer < NumLayers; layer++) begin
      for (int slot = 0; slot < StubsPerLayer; slot++) begin
        assoc_stub_t stub = cand.stubs[layer][slot];
        if (stub.valid) begin
          text = {
            text,
            $sformatf(
                " L%0d.%0d(y %0d z %0d id %0d.%0d)",
                layer,
                slot,
                int'(stub.residual),
                int'(stub.z),
                stub.id.link,
                stub.id.index
            )
          };
        end
      end
    end
    return text;
  endfunction

  // case classes of one candidate, counted when it is scheduled
  function automatic void classify(assoc_cand_t cand, cfg_t cfg, track_lane_t lane, bit reject,
                                   string label);
    est_choice_t choice;
    int chi2;
    int cut;
    count({"label ", label});
    if (!cand.bin.valid) begin
      count("invalid candidate");
      return;
    end
    choice = est_model::choose(cand, int'(cfg.residual_cut));
    if (choice.set != '0) patterns[choice.set] = 1'b1;
    count($sformatf("single layers %0d", choice.singles));
    if (choice.lines == 3) begin
      int winners = 0;
      count($sformatf("line %0d used", choice.line));
      for (int line = 0; line < 3; line++) begin
        winners += int'(choice.line_cost[line] == choice.line_cost[choice.line]);
      end
      if (winners > 1) count("lines tie");
    end
    if (choice.singles >= 2) begin
      bit below = 1'b0;
      bit above = 1'b0;
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (choice.kept[layer] == 0) continue;
        if (layer < choice.inner) below = 1'b1;
        if (layer > choice.outer) above = 1'b1;
      end
      if (below) count("estimate below the inner layer");
      if (above) count("estimate above the outer layer");
    end
    for (int layer = 0; layer < NumLayers; layer++) begin
      count($sformatf("layers with %0d stubs", choice.kept[layer]));
      if (choice.kept[layer] == 0) continue;
      if (choice.distance[layer] == int'(cfg.residual_cut)) count("residual at the cut");
      if (choice.distance[layer] == int'(cfg.residual_cut) + 1) count("residual one past the cut");
      if (choice.kept[layer] == 2) begin
        int other = int'(cand.stubs[layer][1-choice.best[layer]].residual) - choice.estimate[layer];
        if ((other < 0 ? -other : other) == choice.distance[layer]) count("residual tie");
      end
      for (int slot = 0; slot < choice.kept[layer]; slot++) begin
        if (int'(cand.stubs[layer][slot].residual) == ResidualMin) count("residual -2048");
        if (int'(cand.stubs[layer][slot].residual) == ResidualMax) count("residual 2047");
      end
    end
    chi2 = est_model::chi2_of(cand, cfg);
    cut = int'(cfg.chi2_cut);
    if (chi2 >= 0) begin
      if (chi2 == cut) count("chi2 at chi2_cut");
      if (chi2 == cut + 1) count("chi2 one past chi2_cut");
      if (chi2 == cut >> 1) count("chi2 at chi2_cut >> 1");
      if (chi2 == (cut >> 1) + 1) count("chi2 one past chi2_cut >> 1");
      if (chi2 == cut >> 2) count("chi2 at chi2_cut >> 2");
      if (chi2 == (cut >> 2) + 1) count("chi2 one past chi2_cut >> 2");
      if (chi2 == CutMax) count("chi2 saturated");
    end
    if (cut == CutMax) count("chi2_cut 4095");
    if (cut == 0) count("chi2_cut 0");
    if (reject) count("fit reject");
    if (lane.track.valid) begin
      count($sformatf("track with min_layers %0d", cfg.min_layers));
      if (lane.track.qpt == 9'sd255) count("qpt at +255");
      if (lane.track.qpt == -9'sd256) count("qpt at -256");
      if (lane.track.tanl == 12'sd2047) count("tanl at +2047");
      if (lane.track.tanl == -12'sd2048) count("tanl at -2048");
      if (lane.track.z0 == 11'sd1023) count("z0 at +1023");
      if (lane.track.z0 == -11'sd1024) count("z0 at -1024");
    end else if (reject) begin
      count($sformatf("reject with min_layers %0d", cfg.min_layers));
    end
  endfunction

  function automatic void schedule(est_event ev, int start);
    ev.fill_random();
    plan.push_back(ev);
    plan_start.push_back(start);
  endfunction

  function automatic est_event new_event(cfg_t cfg);
    est_event ev = new(next_id, cfg);
    next_id++;
    return ev;
  endfunction

  // directed candidates of one configuration, packed into as many events as they need
  function automatic void schedule_list(cfg_t cfg, assoc_cand_t cands[$], string labels[$]);
    est_event ev = null;
    foreach (cands[n]) begin
      if (ev == null) ev = new_event(cfg);
      ev.add(cands[n], labels[n]);
      if (ev.full()) begin
        schedule(ev, last_start() + Period);
        ev = null;
      end
    end
    if (ev != null) schedule(ev, last_start() + Period);
  endfunction

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog at cycle %0d", cycle);

    // outputs of this cycle
    for (int dut = 0; dut < NumDuts; dut++) begin
      if (expected[dut].exists(cycle)) begin
        est_expect_t want = expected[dut][cycle];
        track_lane_t seen = est_track[dut];
        bit named = want.lane.track.valid || want.reject;
        expected[dut].delete(cycle);
        slots++;
        if (seen.track.valid !== want.lane.track.valid || est_reject[dut] !== want.reject
            || (named && (seen.sector !== want.lane.sector || seen.cand !== want.lane.cand))
            || (want.lane.track.valid && seen !== want.lane)) begin
          $display("cycle %0d pipe %0d, %s case", cycle, PipeOf[dut], want.label);
          $display("  seen     %s reject %0d", show(seen), est_reject[dut]);
          $display("  expected %s reject %0d", show(want.lane), want.reject);
          $display("  candidate %s", show_cand(want.cand));
          $display("  min_layers %0d residual_cut %0d chi2_cut %0d qpt_gain %0d phi_origin %0d",
                   want.cfg.min_layers, want.cfg.residual_cut, want.cfg.chi2_cut,
                   want.cfg.qpt_gain, want.cfg.phi_origin[want.lane.sector[0]]);
          $fatal(1, "%s: track mismatch", want.label);
        end
        tracks += int'(want.lane.track.valid);
        rejects += int'(want.reject);
      end else if (est_track[dut].track.valid !== 1'b0 || est_reject[dut] !== 1'b0) begin
        $fatal(1, "cycle %0d pipe %0d output outside its slots", cycle, PipeOf[dut]);
      end
    end

    // reset window
    rst_ni = !(cycle >= reset_from && cycle < reset_to);

    // the configuration is held for one period from the start, and noise otherwise
    sched_track = '0;
    flush_i = 1'b0;
    if (cycle <= held_until) sched_track_cfg = held_cfg;
    else sched_track_cfg = random_cfg();
    if (plan_start.size() > 0 && plan_start[0] == cycle) begin
      est_event ev;
      int parity;
      ev = plan.pop_front();
      parity = int'(ev.index[0]);
      void'(plan_start.pop_front());
      sched_track = '{start: 1'b1, index: ev.index};
      sched_track_cfg = ev.cfg;
      held_cfg = ev.cfg;
      held_until = cycle + Period - 1;
      count($sformatf("events with min_layers %0d", ev.cfg.min_layers));
      count($sformatf("events of parity %0d", parity));
      for (int dut = 0; dut < NumDuts; dut++) begin
        for (int side = 0; side < 2; side++) begin
          for (int k = 0; k < NumCands; k++) begin
            est_expect_t want;
            assoc_cand_t cand = ev.cands[dut][side][k];
            buffer[slot_of(dut, side, parity, k)] = cand;
            est_model::predict(cand, ev.cfg, 2 * PipeOf[dut] + side, k, want.lane, want.reject);
            want.label = ev.labels[dut][side][k];
            want.cand = cand;
            want.cfg = ev.cfg;
            classify(cand, ev.cfg, want.lane, want.reject, want.label);
            expected[dut][cycle+LatEstimator+2*k+side] = want;
          end
        end
      end
    end
  endtask

  task automatic run_until_idle();
    int stop = last_start() + LatEstimator + 2 * NumCands + 4;
    while (plan_start.size() > 0 || cycle < stop) step();
    for (int dut = 0; dut < NumDuts; dut++) begin
      if (expected[dut].num() != 0) $fatal(1, "pipe %0d slots left unchecked", PipeOf[dut]);
    end
  endtask

  function automatic cfg_t open_cfg();
    cfg_t cfg = random_cfg();
    cfg.min_layers = '0;
    cfg.residual_cut = 12'(CutMax);
    cfg.chi2_cut = 12'(CutMax);
    return cfg;
  endfunction

  // setup check that a directed candidate lands where it is meant to
  function automatic void expect_setup(bit condition, string what, assoc_cand_t cand);
    if (!condition) begin
      $display("  %s", show_cand(cand));
      $fatal(1, "setup: %s", what);
    end
  endfunction

  // every non-empty layer pattern, one stub per layer, then one or two
  task automatic test_patterns();
    assoc_cand_t cands[$];
    string labels[$];
    for (int pass = 0; pass < 2; pass++) begin
      for (int set = 1; set < 128; set++) begin
        assoc_cand_t cand = line_cand(NumLayers'(set), int'($urandom_range(1600)) - 800,
                                      int'($urandom_range(1600)) - 800, 30,
                                      int'($urandom_range(1200)) - 600,
                                      int'($urandom_range(1200)) - 600);
        if (pass == 1) begin
          for (int layer = 0; layer < NumLayers; layer++) begin
            if (set[layer] && $urandom_range(1) == 0) begin
              add_second(cand, layer, int'(cand.stubs[layer][0].residual) + 1500 - 3000 * int'(
                         cand.stubs[layer][0].residual > 0), int'($urandom_range(8000)) - 4000,
                         $urandom_range(1) == 1);
            end
          end
        end
        cands.push_back(cand);
        labels.push_back(pass == 0 ? "pattern" : "pattern with two stubs");
      end
    end
    schedule_list(open_cfg(), cands, labels);
    run_until_idle();
  endtask

  // residual cut edges: layers exactly at the cut and one past it
  task automatic test_cut_edges();
    int cuts[$] = '{0, 1, 37, 300, 1000, 2047};
    foreach (cuts[c]) begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      cfg.residual_cut = 12'(cuts[c]);
      for (int n = 0; n < 12; n++) begin
        int sign = (n % 2 == 0) ? 1 : -1;
        int past = (n % 4 >= 2) ? 1 : 0;
        int base = (cuts[c] > 1000) ? -sign * 1000 : int'($urandom_range(1000)) - 500;
        int rise = (cuts[c] > 1000) ? 0 : int'($urandom_range(300)) - 150;
        est_choice_t choice;
        assoc_cand_t cand;
        int tries = 0;

        // Layers 0 and 3 set line A, layer 1 sits on it and layer 2 at the cut. The case is
        // drawn again until line A is the one used.
        do begin
          tries++;
          if (tries > 1000) $fatal(1, "setup: line A is not used at the cut %0d", cuts[c]);
          if (tries > 1 && cuts[c] <= 1000) begin
            base = int'($urandom_range(1000)) - 500;
            rise = int'($urandom_range(300)) - 150;
          end
          cand = empty_cand($urandom_range(31), $urandom_range(31));
          put_stub(cand, 0, 0, base, 0);
          put_stub(cand, 3, 0, base + rise, 300);
          choice = est_model::choose(cand, cuts[c]);
          put_stub(cand, 1, 0, choice.estimate[1], 100);
          put_stub(cand, 2, 0, choice.estimate[2] + sign * (cuts[c] + past), 200);

          // double layers, the best stub exactly at the cut or one past it, the other further
          // out
          put_stub(cand, 4, 0, choice.estimate[4] + sign * cuts[c], 400);
          put_stub(cand, 4, 1, choice.estimate[4] + sign * (cuts[c] + 5), -400);
          put_stub(cand, 5, 0, choice.estimate[5] + sign * (cuts[c] + 1), 500);
          put_stub(cand, 5, 1, choice.estimate[5] + sign * (cuts[c] + 9), -500);
          if (n % 3 == 0) begin
            assoc_stub_t swap = cand.stubs[4][0];
            cand.stubs[4][0] = cand.stubs[4][1];
            cand.stubs[4][1] = swap;
          end
          if (n % 3 == 1) begin
            int other = (cuts[c] > 1000) ? sign : -sign;
            put_stub(cand, 6, 0, choice.estimate[6] + other * (cuts[c] + 2), 600);
            put_stub(cand, 6, 1, choice.estimate[6] + other * cuts[c], -600);
          end
          choice = est_model::choose(cand, cuts[c]);
        end while (choice.line != 0);
        expect_setup(choice.distance[1] == 0 && choice.distance[2] == cuts[c] + past
                     && choice.set[2] == (past == 0), "single layer at the cut", cand);
        expect_setup(choice.set[4] && choice.distance[4] == cuts[c], "double layer at the cut",
                     cand);
        expect_setup(!choice.set[5] && choice.distance[5] == cuts[c] + 1,
                     "double layer one past the cut", cand);
        expect_setup(n % 3 != 1 || (choice.set[6] && choice.best[6] == 1),
                     "second stub at the cut", cand);
        cands.push_back(cand);
        labels.push_back("residual cut");
      end
      schedule_list(cfg, cands, labels);
    end

    // largest cut, the extremes of the residual range are 4095 apart and both kept
    begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      for (int n = 0; n < 8; n++) begin
        assoc_cand_t cand = empty_cand($urandom_range(31), $urandom_range(31));
        int far = (n % 2 == 0) ? ResidualMax : ResidualMin;
        int near = (n % 2 == 0) ? ResidualMin : ResidualMax;
        for (int layer = 0; layer < 4; layer++) put_stub(cand, layer, 0, near, 50 * layer);
        put_stub(cand, 4, 0, far, 0);
        put_stub(cand, 4, 1, near + ((n % 2 == 0) ? 1 : -1) * int'($urandom_range(3000)), 0);
        put_stub(cand, 5, 0, far, 10);
        put_stub(cand, 5, 1, far, -10);
        cands.push_back(cand);
        labels.push_back("residual extremes");
      end
      cfg.residual_cut = 12'(CutMax);
      schedule_list(cfg, cands, labels);
    end
    run_until_idle();
  endtask

  // Ties of |y - m_l| keep the first stub, in layers above and below the single layers. Two
  // single layers give line A alone. Three lie on a flat line, where the three lines agree, because
  // stubs placed around line A would otherwise favour line B or C.
  task automatic test_ties();
    cfg_t cfg = open_cfg();
    assoc_cand_t cands[$];
    string labels[$];
    cfg.residual_cut = 12'd900;
    for (int n = 0; n < 32; n++) begin
      bit flat = n % 4 >= 2;
      logic [NumLayers-1:0] line_layers = (n % 2 == 0) ? 7'b0000011 : 7'b1100000;
      assoc_cand_t cand;
      est_choice_t choice;
      int m[NumLayers];
      int distance = int'($urandom_range(400));
      if (flat) line_layers = (n % 2 == 0) ? 7'b0000111 : 7'b1110000;
      cand = line_cand(line_layers, int'($urandom_range(600)) - 300,
                       flat ? 0 : int'($urandom_range(1000)) - 500, flat ? 0 : 10,
                       int'($urandom_range(400)) - 200, 100);
      choice = est_model::choose(cand, 900);
      m = choice.estimate;
      for (int layer = 0; layer < NumLayers; layer++) begin
        int z_first = int'($urandom_range(6000)) - 3000;
        int z_second = int'($urandom_range(6000)) - 3000;
        if (line_layers[layer]) continue;
        case ((n + layer) % 3)
          0: begin
            put_stub(cand, layer, 0, m[layer] - distance, z_first);
            put_stub(cand, layer, 1, m[layer] + distance, z_second);
          end
          1: begin
            put_stub(cand, layer, 0, m[layer] + distance, z_first);
            put_stub(cand, layer, 1, m[layer] - distance, z_second);
          end
          default: begin
            put_stub(cand, layer, 0, m[layer] + distance, z_first);
            put_stub(cand, layer, 1, m[layer] + distance, z_second);
          end
        endcase
      end
      choice = est_model::choose(cand, 900);
      for (int layer = 0; layer < NumLayers; layer++) begin
        expect_setup(choice.estimate[layer] == m[layer]
                     && (line_layers[layer] || choice.best[layer] == 0),
                     "tie keeps the first stub", cand);
      end
      cands.push_back(cand);
      labels.push_back("residual tie");
    end
    schedule_list(cfg, cands, labels);
    run_until_idle();
  endtask

  function automatic int line_at(int offset, int slope, int layer);
    return offset + (slope * Radius[layer]) / 1024;
  endfunction

  // a stub near the line and a random one, in random order
  function automatic void add_pair(ref assoc_cand_t cand, input int layer, input int near);
    int z = int'($urandom_range(8000)) - 4000;
    if ($urandom_range(1) == 0) begin
      put_stub(cand, layer, 0, near, z);
      put_stub(cand, layer, 1, int'($urandom_range(4000)) - 2000, -z);
    end else begin
      put_stub(cand, layer, 0, int'($urandom_range(4000)) - 2000, -z);
      put_stub(cand, layer, 1, near, z);
    end
  endfunction

  // first estimate: stubs on a sloped line (a peak a column off the track), no, one, two and
  // seven single layers, and estimates below and above the single layers
  task automatic test_first_estimate();
    // sloped line, where a flat estimate would drop a layer at the default cut
    begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      int ends[4] = '{0, 1, 5, 6};
      cfg.residual_cut = 12'd1024;
      cfg.min_layers = 3'd5;
      for (int n = 0; n < 32; n++) begin
        int slope = ((n % 2 == 0) ? 1 : -1) * int'($urandom_range(1400, 1300));
        int offset = -(slope * 1280) / 1024 + int'($urandom_range(200)) - 100;
        int true_y[NumLayers];
        logic [NumLayers-1:0] noisy = '0;
        real flat = 0.0;
        int singles = 0;
        bit flat_drops = 1'b0;
        est_choice_t choice;
        assoc_cand_t cand = line_cand(7'b1111111, offset, slope, 8,
                                      int'($urandom_range(400)) - 200,
                                      int'($urandom_range(400)) - 200);
        cand.bin.valid = 1'b1;
        for (int k = 0; k < n % 3; k++) noisy[ends[$urandom_range(3)]] = 1'b1;
        for (int layer = 0; layer < NumLayers; layer++) begin
          true_y[layer] = int'(cand.stubs[layer][0].residual);
          if (noisy[layer]) begin
            add_second(cand, layer, int'($urandom_range(200)) - 100,
                       int'($urandom_range(8000)) - 4000, $urandom_range(1) == 1);
          end else begin
            flat += real'(true_y[layer]);
            singles++;
          end
        end
        flat = flat / real'(singles);
        for (int layer = 0; layer < NumLayers; layer++) begin
          if (real'(true_y[layer]) - flat > 1024.0 || flat - real'(true_y[layer]) > 1024.0) begin
            flat_drops = 1'b1;
          end
        end
        choice = est_model::choose(cand, 1024);
        expect_setup(flat_drops, "sloped line: a flat estimate drops a layer", cand);
        for (int layer = 0; layer < NumLayers; layer++) begin
          expect_setup(choice.set[layer]
                       && int'(cand.stubs[layer][choice.best[layer]].residual) == true_y[layer],
                       "sloped line: every true stub is kept", cand);
        end
        cands.push_back(cand);
        labels.push_back("sloped line");
      end
      schedule_list(cfg, cands, labels);
    end

    // no single layer, every estimate is 0
    begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      cfg.residual_cut = 12'($urandom_range(1500, 100));
      for (int n = 0; n < 16; n++) begin
        logic [NumLayers-1:0] layers = NumLayers'($urandom_range(127, 1)) | NumLayers'(1 << (n % 7));
        assoc_cand_t cand = empty_cand($urandom_range(31), $urandom_range(31));
        est_choice_t choice;
        for (int layer = 0; layer < NumLayers; layer++) begin
          if (layers[layer]) add_pair(cand, layer, int'($urandom_range(600)) - 300);
        end
        choice = est_model::choose(cand, int'(cfg.residual_cut));
        expect_setup(choice.singles == 0, "no single layer", cand);
        for (int layer = 0; layer < NumLayers; layer++) begin
          expect_setup(choice.estimate[layer] == 0, "no single layer: estimate 0", cand);
        end
        cands.push_back(cand);
        labels.push_back("no single layer");
      end
      schedule_list(cfg, cands, labels);
    end

    // one single layer, every estimate is its residual
    begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      cfg.residual_cut = 12'($urandom_range(600, 100));
      for (int n = 0; n < 16; n++) begin
        int single = n % NumLayers;
        int y = int'($urandom_range(3000)) - 1500;
        assoc_cand_t cand = empty_cand($urandom_range(31), $urandom_range(31));
        est_choice_t choice;
        put_stub(cand, single, 0, y, int'($urandom_range(2000)) - 1000);
        for (int layer = 0; layer < NumLayers; layer++) begin
          if (layer != single && $urandom_range(3) != 0) begin
            add_pair(cand, layer, y + int'($urandom_range(400)) - 200);
          end
        end
        choice = est_model::choose(cand, int'(cfg.residual_cut));
        expect_setup(choice.singles == 1 && choice.inner == single, "one single layer", cand);
        for (int layer = 0; layer < NumLayers; layer++) begin
          expect_setup(choice.estimate[layer] == y, "one single layer: its residual", cand);
        end
        cands.push_back(cand);
        labels.push_back("one single layer");
      end
      schedule_list(cfg, cands, labels);
    end

    // two single layers, inside the range, the two ends, and any pair
    begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      cfg.residual_cut = 12'($urandom_range(300, 60));
      for (int n = 0; n < 48; n++) begin
        int inner;
        int outer;
        int slope = int'($urandom_range(1600)) - 800;
        int offset = -(slope * 1280) / 1024 + int'($urandom_range(400)) - 200;
        assoc_cand_t cand = empty_cand($urandom_range(31), $urandom_range(31));
        est_choice_t choice;
        case (n % 3)
          0: begin
            inner = 2 + int'($urandom_range(1));
            outer = inner + 1 + int'($urandom_range(3 - inner));
          end
          1: begin
            inner = 0;
            outer = NumLayers - 1;
          end
          default: begin
            inner = int'($urandom_range(NumLayers - 2));
            outer = inner + 1 + int'($urandom_range(NumLayers - 2 - inner));
          end
        endcase
        put_stub(cand, inner, 0, line_at(offset, slope, inner) + int'($urandom_range(8)) - 4, 0);
        put_stub(cand, outer, 0, line_at(offset, slope, outer) + int'($urandom_range(8)) - 4, 0);
        for (int layer = 0; layer < NumLayers; layer++) begin
          if (layer == inner || layer == outer) continue;
          if (n % 3 == 0 || $urandom_range(2) != 0) begin
            add_pair(cand, layer, line_at(offset, slope, layer) + int'($urandom_range(60)) - 30);
          end
        end
        choice = est_model::choose(cand, int'(cfg.residual_cut));
        expect_setup(choice.singles == 2 && choice.inner == inner && choice.outer == outer,
                     "two single layers", cand);

        // the estimate follows the line through the two stubs, to rounding
        for (int layer = 0; layer < NumLayers; layer++) begin
          real y_inner = real'(cand.stubs[inner][0].residual);
          real y_outer = real'(cand.stubs[outer][0].residual);
          real line = y_inner + (y_outer - y_inner) * real'(Radius[layer] - Radius[inner])
              / real'(Radius[outer] - Radius[inner]);
          real error = real'(choice.estimate[layer]) - line;
          expect_setup(error < 5.0 && error > -5.0, "two single layers: estimate on the line",
                       cand);
        end
        cands.push_back(cand);
        labels.push_back("two single layers");
      end
      schedule_list(cfg, cands, labels);
    end

    // seven single layers, noise beyond the cut in some
    begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      cfg.residual_cut = 12'd200;
      for (int n = 0; n < 16; n++) begin
        int slope = int'($urandom_range(2000)) - 1000;
        int offset = -(slope * 1280) / 1024 + int'($urandom_range(400)) - 200;
        assoc_cand_t cand = line_cand(7'b1111111, offset, slope, (n % 2 == 0) ? 20 : 300,
                                      int'($urandom_range(400)) - 200,
                                      int'($urandom_range(400)) - 200);
        est_choice_t choice = est_model::choose(cand, 200);
        cand.bin.valid = 1'b1;
        expect_setup(choice.singles == NumLayers, "seven single layers", cand);
        cands.push_back(cand);
        labels.push_back("seven single layers");
      end
      schedule_list(cfg, cands, labels);
    end
    run_until_idle();
  endtask

  // a stub near the line y and one far from it, in random order
  function automatic void add_far_pair(ref assoc_cand_t cand, input int layer, input int y,
                                       input int far);
    int sign = ($urandom_range(1) == 0) ? 1 : -1;
    int z = int'($urandom_range(8000)) - 4000;
    int other = y + sign * far;
    if (other > ResidualMax || other < ResidualMin) other = y - sign * far;
    if ($urandom_range(1) == 0) begin
      put_stub(cand, layer, 0, y, z);
      put_stub(cand, layer, 1, other, -z);
    end else begin
      put_stub(cand, layer, 0, other, -z);
      put_stub(cand, layer, 1, y, z);
    end
  endfunction

  // a track with single stubs in the given layers and a near and a far stub in the others, the
  // lowest and the highest single stub moved off the track by up to shift
  function automatic assoc_cand_t bent_cand(logic [NumLayers-1:0] singles, int shift, int far);
    assoc_cand_t cand = empty_cand($urandom_range(31), $urandom_range(31));
    int slope = int'($urandom_range(1200)) - 600;
    int offset = -(slope * 1280) / 1024 + int'($urandom_range(400)) - 200;
    int lowest = -1;
    int highest = -1;
    cand.bin.valid = 1'b1;
    for (int layer = 0; layer < NumLayers; layer++) begin
      int y = line_at(offset, slope, layer) + int'($urandom_range(6)) - 3;
      int z = int'($urandom_range(4000)) - 2000;
      if (singles[layer]) begin
        if (lowest < 0) lowest = layer;
        highest = layer;
        put_stub(cand, layer, 0, y, z);
      end else begin
        add_far_pair(cand, layer, y, far);
      end
    end
    for (int n = 0; n < 2; n++) begin
      int layer = (n == 0) ? lowest : highest;
      int moved = int'(cand.stubs[layer][0].residual) + int'($urandom_range(2 * shift)) - shift;
      if ($urandom_range(2) != 0) begin
        cand.stubs[layer][0].residual = ResidualWidth'(clamp_residual(moved));
      end
    end
    return cand;
  endfunction

  // lowest (end 0) or highest (end 1) layer of a set
  function automatic int choice_end(logic [NumLayers-1:0] layers, int end_index);
    int found = -1;
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (layers[layer] && (found < 0 || end_index == 1)) found = layer;
    end
    return found;
  endfunction

  // two lines leave different layers or keep different stubs
  function automatic bit differs(est_choice_t choice, int first, int second);
    if (choice.line_set[first] != choice.line_set[second]) return 1'b1;
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (choice.line_set[first][layer]
          && choice.line_best[first][layer] != choice.line_best[second][layer]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [NumLayers-1:0] random_singles(int size);
    logic [NumLayers-1:0] layers = '0;
    while ($countones(layers) < size) layers[$urandom_range(NumLayers - 1)] = 1'b1;
    return layers;
  endfunction

  // first-estimate lines: a noise stub alone in layer 0 or 6, two to four single layers, and
  // ties between lines
  task automatic test_lines();
    // A noise stub alone in an end layer takes line A off the track, so that too few layers
    // are left under it. Line B (noise in layer 0) or C (layer 6) runs through the track.
    begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      cfg.residual_cut = 12'($urandom_range(300, 150));
      cfg.min_layers = 3'd5;
      for (int n = 0; n < 32; n++) begin
        int noise_layer = (n % 2 == 0) ? 0 : NumLayers - 1;
        int line = (noise_layer == 0) ? 1 : 2;
        logic [NumLayers-1:0] track = ~NumLayers'(1 << noise_layer);
        assoc_cand_t cand;
        est_choice_t choice;
        int tries = 0;
        do begin
          int slope = int'($urandom_range(1000)) - 500;
          int offset = -(slope * 1280) / 1024 + int'($urandom_range(300)) - 150;
          int true_y = line_at(offset, slope, noise_layer);
          int sign = (true_y > 0) ? -1 : 1;
          tries++;
          if (tries > 1000) $fatal(1, "setup: no noise end case found");
          cand = line_cand(track, offset, slope, 6, int'($urandom_range(400)) - 200,
                           int'($urandom_range(400)) - 200);
          cand.bin.valid = 1'b1;
          for (int layer = 1; layer < NumLayers - 1; layer++) begin
            if (layer != noise_layer && $urandom_range(3) == 0) begin
              add_second(cand, layer, clamp_residual(int'(cand.stubs[layer][0].residual)
                         + (($urandom_range(1) == 0) ? 1 : -1) * int'($urandom_range(1800, 900))),
                         int'($urandom_range(8000)) - 4000, $urandom_range(1) == 1);
            end
          end
          put_stub(cand, noise_layer, 0, clamp_residual(true_y + sign * int'($urandom_range(
                   1800, 800))), int'($urandom_range(8000)) - 4000);
          choice = est_model::choose(cand, int'(cfg.residual_cut));
        end while (choice.singles < 3 || choice.line_count[0] >= int'(cfg.min_layers));
        expect_setup(choice.line == line && choice.set == track,
                     "noise end: the other line keeps the whole track", cand);
        cands.push_back(cand);
        labels.push_back(noise_layer == 0 ? "noise alone in layer 0" : "noise alone in layer 6");
      end
      schedule_list(cfg, cands, labels);
    end

    // Two single layers give line A only, also where a flat estimate at either single stub
    // would keep more layers.
    begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      cfg.residual_cut = 12'd200;
      for (int n = 0; n < 16; n++) begin
        assoc_cand_t cand;
        est_choice_t choice;
        int flat[NumLayers];
        logic [NumLayers-1:0] flat_set;
        int best[NumLayers];
        int distance[NumLayers];
        int noise_layer;
        int tries = 0;
        do begin
          logic [NumLayers-1:0] singles = random_singles(2);
          tries++;
          if (tries > 1000) $fatal(1, "setup: no two-layer case found");
          cand = bent_cand(singles, 0, 1500);
          noise_layer = (n % 2 == 0) ? choice_end(singles, 0) : choice_end(singles, 1);
          cand.stubs[noise_layer][0].residual = ResidualWidth'(clamp_residual(int'(
              cand.stubs[noise_layer][0].residual) + int'($urandom_range(1200, 600))));
          choice = est_model::choose(cand, 200);
          for (int layer = 0; layer < NumLayers; layer++) begin
            flat[layer] = int'(cand.stubs[choice_end(singles, n % 2 == 0 ? 1 : 0)][0].residual);
          end
          est_model::select(cand, 200, flat, flat_set, best, distance);
        end while ($countones(flat_set) <= choice.line_count[0]);
        expect_setup(choice.singles == 2 && choice.lines == 1, "two single layers, line A only",
                     cand);
        cands.push_back(cand);
        labels.push_back("lines of two single layers");
      end
      schedule_list(cfg, cands, labels);
    end

    // three and four single layers, ends on and off the track
    for (int size = 3; size <= 4; size++) begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      cfg.residual_cut = 12'($urandom_range(400, 100));
      for (int n = 0; n < 32; n++) begin
        assoc_cand_t cand = bent_cand(random_singles(size), 3 * int'(cfg.residual_cut), 1500);
        est_choice_t choice = est_model::choose(cand, int'(cfg.residual_cut));
        expect_setup(choice.singles == size && choice.lines == 3, "single layers", cand);
        if (size == 3) begin
          expect_setup(choice.line_inner[1] == choice.line_outer[2],
                       "three single layers: B and C share the middle layer", cand);
        end
        cands.push_back(cand);
        labels.push_back($sformatf("lines of %0d single layers", size));
      end
      schedule_list(cfg, cands, labels);
    end

    // Ties between lines with equal sums that keep different stubs. Layers 0, 1, 5 and 6 hold
    // one stub each, so that every line runs through two of them and drops the other two. Each
    // of layers 2, 3 and 4 holds one stub on each of two lines, chosen per tie.
    begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      string kinds[4] = '{"A, B and C", "A and B", "A and C", "B and C"};
      int pairs[4][3][2] = '{
          '{'{0, 1}, '{0, 2}, '{1, 2}},
          '{'{0, 1}, '{0, 1}, '{0, 1}},
          '{'{0, 2}, '{0, 2}, '{0, 2}},
          '{'{1, 2}, '{1, 2}, '{1, 2}}
      };
      int singles[4] = '{0, 1, 5, 6};
      int inner[3] = '{0, 1, 0};
      int outer[3] = '{6, 6, 5};
      cfg.residual_cut = 12'd250;
      for (int n = 0; n < 4 * 8; n++) begin
        int kind = n % 4;
        assoc_cand_t cand;
        est_choice_t choice;
        int costs[3];
        bit tied;
        int tries = 0;
        do begin
          int y[NumLayers];
          int estimate[3][NumLayers];
          tries++;
          if (tries > 10000) $fatal(1, "setup: no tie of lines %s found", kinds[kind]);
          cand = empty_cand($urandom_range(31), $urandom_range(31));
          cand.bin.valid = 1'b1;
          foreach (singles[k]) begin
            y[singles[k]] = int'($urandom_range(2400)) - 1200;
            put_stub(cand, singles[k], 0, y[singles[k]], int'($urandom_range(4000)) - 2000);
          end
          for (int line = 0; line < 3; line++) begin
            est_model::line_estimate(inner[line], outer[line], y[inner[line]], y[outer[line]],
                                     estimate[line]);
          end
          for (int layer = 2; layer <= 4; layer++) begin
            int first = $urandom_range(1);
            for (int slot = 0; slot < 2; slot++) begin
              int line = pairs[kind][layer-2][slot^first];
              put_stub(cand, layer, slot, clamp_residual(estimate[line][layer]),
                       int'($urandom_range(4000)) - 2000);
            end
          end
          choice = est_model::choose(cand, 250);
          costs = choice.line_cost;
          case (kind)
            0: tied = costs[0] == costs[1] && costs[1] == costs[2];
            1: tied = costs[0] == costs[1] && costs[0] < costs[2];
            2: tied = costs[0] == costs[2] && costs[0] < costs[1];
            default: tied = costs[1] == costs[2] && costs[1] < costs[0];
          endcase
          if (kind < 3) tied &= differs(choice, 0, 1) || differs(choice, 0, 2);
          else tied &= differs(choice, 1, 2);
        end while (!tied);
        expect_setup(choice.singles == 4 && choice.lines == 3
                     && choice.line == (kind == 3 ? 1 : 0), "tie between lines", cand);
        cands.push_back(cand);
        labels.push_back({"tie of lines ", kinds[kind]});
      end
      schedule_list(cfg, cands, labels);
    end
    run_until_idle();
  endtask

  // A noise stub alone in layer 0 or 6 that line A keeps, while A drops one true layer and so
  // leaves as many layers as the line through the track. The sums of clipped distances pick the
  // track. The first two are the worked case of the design review and its mirror.
  task automatic test_noise_tie();
    cfg_t cfg = open_cfg();
    assoc_cand_t cands[$];
    string labels[$];
    cfg.residual_cut = 12'd1024;
    cfg.chi2_cut = 12'd2047;
    for (int n = 0; n < 2; n++) begin
      int noise_layer = (n == 0) ? 0 : NumLayers - 1;
      logic [NumLayers-1:0] track = ~NumLayers'(1 << noise_layer);
      assoc_cand_t cand = empty_cand($urandom_range(31), $urandom_range(31));
      est_choice_t choice;
      track_lane_t lane;
      bit reject;
      cand.bin.valid = 1'b1;
      for (int layer = 0; layer < NumLayers; layer++) begin
        put_stub(cand, layer, 0, layer == noise_layer ? (n == 0 ? 1200 : 1500) : 0,
                 int'($urandom_range(2000)) - 1000);
      end
      choice = est_model::choose(cand, 1024);
      expect_setup(choice.line_count[0] == 6 && choice.line_count[0] >= choice.line_count[1]
                   && choice.line_count[0] >= choice.line_count[2],
                   "noise tie: line A keeps as many layers as the others", cand);
      expect_setup(n != 0 || (choice.line_cost[0] == 3368 && choice.line_cost[1] == 1025
                   && choice.line_cost[2] == 3047), "noise tie: the worked costs", cand);
      est_model::predict(cand, cfg, 0, 0, lane, reject);
      expect_setup(choice.line == n + 1 && choice.set == track && lane.track.valid
                   && int'(lane.track.quality) == 6, "noise tie: the track is fitted", cand);
      cands.push_back(cand);
      labels.push_back("noise tie, worked case");
    end
    schedule_list(cfg, cands, labels);
    cands.delete();
    labels.delete();

    // random tracks and cuts, some with a second stub in an inner layer
    for (int n = 0; n < 64; n++) begin
      int noise_layer = (n % 2 == 0) ? 0 : NumLayers - 1;
      int line = (noise_layer == 0) ? 1 : 2;
      logic [NumLayers-1:0] track = ~NumLayers'(1 << noise_layer);
      int cut;
      assoc_cand_t cand;
      est_choice_t choice;
      int tries = 0;
      if (n % 8 == 0) cfg.residual_cut = 12'($urandom_range(1200, 300));
      cut = int'(cfg.residual_cut);
      do begin
        int slope = int'($urandom_range(800)) - 400;
        int offset = -(slope * 1280) / 1024 + int'($urandom_range(300)) - 150;
        int true_y = line_at(offset, slope, noise_layer);
        int sign = ($urandom_range(1) == 0) ? -1 : 1;
        tries++;
        if (tries > 20000) $fatal(1, "setup: no noise tie case found");
        cand = line_cand(track, offset, slope, 4, int'($urandom_range(400)) - 200,
                         int'($urandom_range(400)) - 200);
        cand.bin.valid = 1'b1;
        for (int layer = 1; layer < NumLayers - 1; layer++) begin
          if ($urandom_range(4) == 0) begin
            add_second(cand, layer, clamp_residual(int'(cand.stubs[layer][0].residual)
                       + (($urandom_range(1) == 0) ? 1 : -1) * int'($urandom_range(3000, 2 * cut))),
                       int'($urandom_range(8000)) - 4000, $urandom_range(1) == 1);
          end
        end
        put_stub(cand, noise_layer, 0, clamp_residual(true_y + sign * int'($urandom_range(
                 2 * cut, cut + 1))), int'($urandom_range(8000)) - 4000);
        choice = est_model::choose(cand, cut);
      end while (choice.singles < 3 || choice.line_count[0] < choice.line_count[line]
                 || choice.line_count[0] < choice.line_count[3-line]
                 || !choice.line_set[0][noise_layer] || choice.line_set[line] != track);
      expect_setup(choice.line == line, "noise tie: the line through the track is used", cand);
      cands.push_back(cand);
      labels.push_back(noise_layer == 0 ? "noise tie in layer 0" : "noise tie in layer 6");
      if (n % 8 == 7) begin
        schedule_list(cfg, cands, labels);
        cands.delete();
        labels.delete();
      end
    end
    run_until_idle();
  endtask

  // residual reference: a noise stub next to the bin centre in the layer of a true stub that
  // sits far from the centre, where the bin-centre residual would keep the noise
  task automatic test_residual_reference();
    int cuts[$] = '{150, 400, CutMax};
    foreach (cuts[c]) begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      cfg.residual_cut = 12'(cuts[c]);
      cfg.min_layers = 3'd4;
      for (int n = 0; n < 24; n++) begin
        int sign = (n % 2 == 0) ? 1 : -1;
        int offset = sign * int'($urandom_range(1200, 500));
        logic [NumLayers-1:0] noisy = NumLayers'(1 << (n % NumLayers));
        assoc_cand_t cand;
        est_choice_t choice;
        if (n >= 14) noisy |= NumLayers'(1 << ((n + 3) % NumLayers));
        cand = line_cand(7'b1111111, offset, int'($urandom_range(40)) - 20, 12,
                         int'($urandom_range(400)) - 200, int'($urandom_range(400)) - 200);
        for (int layer = 0; layer < NumLayers; layer++) begin
          if (noisy[layer]) begin
            int noise_y = int'($urandom_range(160)) - 80;
            add_second(cand, layer, noise_y, int'($urandom_range(8000)) - 4000, (n / 2) % 2 == 0);
          end
        end
        choice = est_model::choose(cand, cuts[c]);
        for (int layer = 0; layer < NumLayers; layer++) begin
          if (noisy[layer]) begin
            int true_slot = choice.best[layer];
            int true_y = int'(cand.stubs[layer][true_slot].residual);
            int from_centre[2];
            for (int slot = 0; slot < 2; slot++) begin
              from_centre[slot] = int'(cand.stubs[layer][slot].residual);
              if (from_centre[slot] < 0) from_centre[slot] = -from_centre[slot];
            end
            expect_setup((true_y < 0) == (offset < 0) && from_centre[1-true_slot]
                         < from_centre[true_slot] && choice.set[layer],
                         "residual reference: the first estimate keeps the true stub", cand);
          end
        end
        cands.push_back(cand);
        labels.push_back("residual reference");
      end
      schedule_list(cfg, cands, labels);
    end
    run_until_idle();
  endtask

  // a base candidate whose chi2 is known, placed in events around the cut and its shifts
  task automatic test_chi2();
    int bases = 0;
    int tries = 0;
    while (bases < 6) begin
      cfg_t cfg = open_cfg();
      assoc_cand_t base = line_cand(NumLayers'($urandom_range(127, 60)), int'($urandom_range(800)) -
                                    400, int'($urandom_range(800)) - 400,
                                    int'($urandom_range(160, 20)), 0, 0);
      int chi2 = est_model::chi2_of(base, cfg);
      int layers = 0;
      tries++;
      if (tries > 2000) $fatal(1, "setup: no chi2 base candidates found");
      if (chi2 < 4 || chi2 > 1000) continue;
      bases++;
      for (int layer = 0; layer < NumLayers; layer++) layers += int'(base.stubs[layer][0].valid);
      for (int variant = 0; variant < 6; variant++) begin
        int cuts[6] = '{chi2, chi2 - 1, 2 * chi2, 2 * chi2 - 1, 4 * chi2, 4 * chi2 - 1};
        int grade[6] = '{2, -1, 1, 2, 0, 1};
        assoc_cand_t cands[$];
        string labels[$];
        track_lane_t lane;
        bit reject;
        cfg.chi2_cut = 12'(cuts[variant]);
        est_model::predict(base, cfg, 0, 0, lane, reject);
        if (grade[variant] < 0) begin
          expect_setup(reject, "chi2 one past the cut rejects", base);
        end else begin
          expect_setup(!reject && int'(lane.track.quality) == layers - grade[variant],
                       $sformatf("quality grade at chi2_cut %0d, chi2 %0d", cuts[variant], chi2),
                       base);
        end
        for (int copy = 0; copy < 8; copy++) begin
          assoc_cand_t cand = base;
          cand.bin = random_bin_cand().bin;
          cand.bin.valid = 1'b1;
          for (int layer = 0; layer < NumLayers; layer++) begin
            if (cand.stubs[layer][0].valid) cand.stubs[layer][0].id = random_id();
          end
          cands.push_back(cand);
          labels.push_back("chi2 grading");
        end
        schedule_list(cfg, cands, labels);
      end
    end

    // saturated chi2 at the largest cut and one below it, and a perfect line at a zero cut
    for (int variant = 0; variant < 3; variant++) begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      cfg.chi2_cut = (variant == 0) ? 12'(CutMax) : (variant == 1) ? 12'(CutMax - 1) : 12'd0;
      for (int n = 0; n < 16; n++) begin
        assoc_cand_t cand;
        int chi2;
        if (variant < 2) begin
          cand = random_bin_cand();
          for (int layer = 0; layer < NumLayers; layer++) begin
            if (layer < 4 + n % 4) put_stub(cand, layer, 0, layer % 2 == 0 ? 1900 : -1900, 0);
          end
        end else begin
          cand = line_cand(NumLayers'($urandom_range(127, 3)), int'($urandom_range(1000)) - 500,
                           int'($urandom_range(1000)) - 500, n % 4 == 0 ? 12 : 0,
                           int'($urandom_range(800)) - 400, int'($urandom_range(800)) - 400);
        end
        chi2 = est_model::chi2_of(cand, cfg);
        if (variant < 2) expect_setup(chi2 == CutMax, "saturated chi2", cand);
        cands.push_back(cand);
        labels.push_back(variant < 2 ? "chi2 saturated" : "chi2 zero cut");
      end
      schedule_list(cfg, cands, labels);
    end
    run_until_idle();
  endtask

  // qpt, tanl and z0 at both ends of their ranges
  task automatic test_saturation();
    cfg_t cfg = open_cfg();
    assoc_cand_t cands[$];
    string labels[$];
    cfg.qpt_gain = CfgReset.qpt_gain;
    for (int n = 0; n < 24; n++) begin
      int kind = n % 6;
      int sign = (kind % 2 == 0) ? 1 : -1;
      assoc_cand_t cand;
      track_lane_t lane;
      bit reject;
      logic [NumLayers-1:0] layers = NumLayers'($urandom_range(127, 1)) | 7'b1000001;
      case (kind / 2)
        0: cand = line_cand(layers, -sign * 1900, sign * 2200, 5, 0, 0);
        1: cand = line_cand(layers, 0, 0, 5, -sign * 7000, sign * 4800);
        default: cand = line_cand(layers, 0, 0, 5, sign * 7900, 0);
      endcase
      if (kind / 2 == 0) cand.bin.col = (sign > 0) ? 5'd31 : 5'd0;
      cand.bin.valid = 1'b1;
      est_model::predict(cand, cfg, 0, 0, lane, reject);
      case (kind)
        0: expect_setup(lane.track.qpt == 9'sd255, "qpt saturates high", cand);
        1: expect_setup(lane.track.qpt == -9'sd256, "qpt saturates low", cand);
        2: expect_setup(lane.track.tanl == 12'sd2047, "tanl saturates high", cand);
        3: expect_setup(lane.track.tanl == -12'sd2048, "tanl saturates low", cand);
        4: expect_setup(lane.track.z0 == 11'sd1023, "z0 saturates high", cand);
        default: expect_setup(lane.track.z0 == -11'sd1024, "z0 saturates low", cand);
      endcase
      cands.push_back(cand);
      labels.push_back("saturation");
    end
    schedule_list(cfg, cands, labels);
    cfg.qpt_gain = 16'hFFFF;
    schedule_list(cfg, cands, labels);
    run_until_idle();
  endtask

  // every min_layers against candidates of every layer count
  task automatic test_min_layers();
    for (int min_layers = 0; min_layers < 8; min_layers++) begin
      cfg_t cfg = open_cfg();
      assoc_cand_t cands[$];
      string labels[$];
      cfg.min_layers = 3'(min_layers);
      for (int n = 0; n < 4 * NumCands; n++) begin
        logic [NumLayers-1:0] layers = '0;
        int size = n % (NumLayers + 1);
        while ($countones(layers) < size) layers[$urandom_range(NumLayers - 1)] = 1'b1;
        cands.push_back(line_cand(layers, int'($urandom_range(1000)) - 500,
                                  int'($urandom_range(1000)) - 500, 20,
                                  int'($urandom_range(1000)) - 500,
                                  int'($urandom_range(1000)) - 500));
        if (n % 9 == 8) cands[n].bin.valid = 1'b0;
        labels.push_back(cands[n].bin.valid ? "min_layers" : "invalid");
      end
      schedule_list(cfg, cands, labels);
    end
    run_until_idle();
  endtask

  // random events, back to back or with gaps, sides and parities alternating
  task automatic test_random(int events, int gap_percent);
    for (int n = 0; n < events; n++) begin
      est_event ev = new_event(random_cfg());
      int gap = Period;
      if ($urandom_range(99) < gap_percent) gap += $urandom_range(2 * Period);
      schedule(ev, last_start() + gap);
    end
    run_until_idle();
  endtask

  // flush drops the slots still in the pipeline
  task automatic test_flush();
    test_random(2, 0);
    schedule(new_event(random_cfg()), last_start() + Period);
    while (plan_start.size() > 0) step();
    repeat (12) step();
    @(negedge clk);
    cycle++;
    flush_i = 1'b1;
    sched_track = '0;
    count("flush");
    for (int dut = 0; dut < NumDuts; dut++) expected[dut].delete();
    repeat (2 * Period) step();
    test_random(3, 0);
  endtask

  // reset in mid-event, the outputs stay idle, then an event in the first cycle out of reset
  task automatic test_reset();
    schedule(new_event(random_cfg()), last_start() + Period);
    while (plan_start.size() > 0) step();
    repeat (LatEstimator + 5) step();
    reset_from = cycle + 1;
    reset_to = cycle + 5;
    step();
    for (int dut = 0; dut < NumDuts; dut++) expected[dut].delete();
    count("reset");
    schedule(new_event(random_cfg()), reset_to);
    test_random(3, 0);
  endtask

  function automatic int unsigned hits(string name);
    return cases.exists(name) ? cases[name] : 0;
  endfunction

  function automatic void summary();
    string line = "  directed";
    string per_min = "";
    $display("estimator: %0d events (parity 0/1 %0d/%0d), %0d slots, %0d tracks, %0d rejects", next_id,
             hits("events of parity 0"), hits("events of parity 1"), slots, tracks, rejects);
    $display("  layer patterns %0d of 127, layers with 0/1/2 stubs %0d/%0d/%0d, invalid %0d",
             $countones(patterns), hits("layers with 0 stubs"), hits("layers with 1 stubs"),
             hits("layers with 2 stubs"), hits("invalid candidate"));
    $display("  single layers 0/1/2/3 to 6/7 %0d/%0d/%0d/%0d/%0d, estimate below/above them %0d/%0d",
             hits("single layers 0"), hits("single layers 1"), hits("single layers 2"),
             hits("single layers 3") + hits("single layers 4") + hits("single layers 5")
             + hits("single layers 6"), hits("single layers 7"),
             hits("estimate below the inner layer"), hits("estimate above the outer layer"));
    $display("  lines A/B/C used %0d/%0d/%0d, ties between lines %0d", hits("line 0 used"),
             hits("line 1 used"), hits("line 2 used"), hits("lines tie"));
    $display("  residual at the cut/one past %0d/%0d, ties %0d, at -2048/2047 %0d/%0d",
             hits("residual at the cut"), hits("residual one past the cut"), hits("residual tie"),
             hits("residual -2048"), hits("residual 2047"));
    $display("  chi2 at/one past chi2_cut %0d/%0d, >> 1 %0d/%0d, >> 2 %0d/%0d, saturated %0d",
             hits("chi2 at chi2_cut"), hits("chi2 one past chi2_cut"), hits("chi2 at chi2_cut >> 1"),
             hits("chi2 one past chi2_cut >> 1"), hits("chi2 at chi2_cut >> 2"),
             hits("chi2 one past chi2_cut >> 2"), hits("chi2 saturated"));
    $display("  chi2_cut 4095/0 %0d/%0d, qpt +255/-256 %0d/%0d, tanl +2047/-2048 %0d/%0d, z0 +1023/-1024 %0d/%0d",
             hits("chi2_cut 4095"), hits("chi2_cut 0"), hits("qpt at +255"), hits("qpt at -256"),
             hits("tanl at +2047"), hits("tanl at -2048"), hits("z0 at +1023"), hits("z0 at -1024"));
    for (int m = 0; m < 8; m++) begin
      per_min = {per_min, $sformatf(" %0d/%0d", hits($sformatf("track with min_layers %0d", m)),
                                    hits($sformatf("reject with min_layers %0d", m)))};
    end
    $display("  tracks/rejects at min_layers 0 to 7:%s", per_min);
    foreach (cases[name]) begin
      if (name.substr(0, 5) == "label ") begin
        line = {line, $sformatf(" %s %0d,", name.substr(6, name.len() - 1), cases[name])};
      end
    end
    $display("%s flush %0d, reset %0d", line, hits("flush"), hits("reset"));
  endfunction

  initial begin
    rst_ni = 1'b0;
    flush_i = 1'b0;
    sched_track = '0;
    sched_track_cfg = CfgReset;
    foreach (buffer[n]) buffer[n] = '0;
    reset_from = 0;
    reset_to = 3;
    repeat (5) step();

    test_patterns();
    test_cut_edges();
    test_ties();
    test_first_estimate();
    test_lines();
    test_noise_tie();
    test_residual_reference();
    test_chi2();
    test_saturation();
    test_min_layers();
    test_random(60, 0);
    test_random(30, 40);
    test_flush();
    test_reset();

    if ($countones(patterns) != 127) $fatal(1, "only %0d layer patterns", $countones(patterns));
    summary();
    $display("TEST PASSED");
    $finish;
  end

endmodule
