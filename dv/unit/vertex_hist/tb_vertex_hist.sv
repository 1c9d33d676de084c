module tb_vertex_hist;
  import bht_pkg::*;
  import vertex_hist_tb_pkg::*;

  localparam int Watchdog = 200000;
  localparam int NumDuts = 2;
  localparam int Short = 0;
  localparam int Long = 1;
  localparam int LongFill = 144;
  localparam int FillOf[NumDuts] = '{MaxTracks / NumOutLinks, LongFill};
  localparam int NumEgress = 2;
  localparam int EgressStart = Period + LatVertex;
  localparam int HeaderAt = EgressStart + LatEgress;
  localparam int TrailerAt = HeaderAt + OutSlots + 1;

  // the result is seen from this cycle after the start pulse, and the
  // configuration is held from the start pulse until the snapshot has passed
  function automatic int result_at(int dut);
    return FillOf[dut] + 7;
  endfunction

  function automatic int hold_of(int dut);
    return FillOf[dut] + 4;
  endfunction

  function automatic int spacing_of(int dut);
    return dut == Short ? Period : FillOf[dut] + 8;
  endfunction

  logic clk = 1'b0;
  logic rst_ni;
  logic flush_i;
  sched_t sched_rank[NumDuts];
  cfg_t sched_rank_cfg[NumDuts];
  vertex_track_t [NumOutLinks-1:0] merge_vertex_track[NumDuts];
  vertex_result_t [1:0] vertex_result[NumDuts];

  sched_t sched_egress;
  event_desc_t sched_egress_desc;
  merge_summary_t [1:0] merge_egress_summary;
  logic egress_rd_parity[NumEgress];
  logic [$clog2(OutSlots)-1:0] egress_rd_slot[NumEgress];
  track_lane_t [NumOutLinks-1:0] merge_egress_track[NumEgress];
  logic [NumOutLinks-1:0] tx_valid[NumEgress];
  logic [NumOutLinks-1:0] tx_ctrl[NumEgress];
  logic [NumOutLinks-1:0][WordWidth-1:0] tx_data[NumEgress];

  bht_vertex u_vertex (
      .clk_i                 (clk),
      .rst_ni                (rst_ni),
      .flush_i               (flush_i),
      .sched_rank_i          (sched_rank[Short]),
      .sched_rank_cfg_i      (sched_rank_cfg[Short]),
      .merge_vertex_track_i  (merge_vertex_track[Short]),
      .vertex_egress_result_o(vertex_result[Short])
  );

  // a fill long enough for the lane sum to reach the saturation
  bht_vertex #(
      .FillCycles(LongFill)
  ) u_vertex_long (
      .clk_i                 (clk),
      .rst_ni                (rst_ni),
      .flush_i               (flush_i),
      .sched_rank_i          (sched_rank[Long]),
      .sched_rank_cfg_i      (sched_rank_cfg[Long]),
      .merge_vertex_track_i  (merge_vertex_track[Long]),
      .vertex_egress_result_o(vertex_result[Long])
  );

  bht_egress #(
      .VertexEnable(1'b1)
  ) u_egress (
      .clk_i                     (clk),
      .rst_ni                    (rst_ni),
      .flush_i                   (flush_i),
      .sched_egress_i            (sched_egress),
      .sched_egress_desc_i       (sched_egress_desc),
      .sched_egress_table_error_i(1'b0),
      .egress_merge_rd_parity_o  (egress_rd_parity[0]),
      .egress_merge_rd_slot_o    (egress_rd_slot[0]),
      .merge_egress_track_i      (merge_egress_track[0]),
      .merge_egress_summary_i    (merge_egress_summary),
      .vertex_egress_result_i    (vertex_result[Short]),
      .tx_valid_o                (tx_valid[0]),
      .tx_ctrl_o                 (tx_ctrl[0]),
      .tx_data_o                 (tx_data[0])
  );

  // fed with the same results, which it must ignore
  bht_egress #(
      .VertexEnable(1'b0)
  ) u_egress_off (
      .clk_i                     (clk),
      .rst_ni                    (rst_ni),
      .flush_i                   (flush_i),
      .sched_egress_i            (sched_egress),
      .sched_egress_desc_i       (sched_egress_desc),
      .sched_egress_table_error_i(1'b0),
      .egress_merge_rd_parity_o  (egress_rd_parity[1]),
      .egress_merge_rd_slot_o    (egress_rd_slot[1]),
      .merge_egress_track_i      (merge_egress_track[1]),
      .merge_egress_summary_i    (merge_egress_summary),
      .vertex_egress_result_i    (vertex_result[Short]),
      .tx_valid_o                (tx_valid[1]),
      .tx_ctrl_o                 (tx_ctrl[1]),
      .tx_data_o                 (tx_data[1])
  );

  always #5 clk = ~clk;

  // merger output buffer by parity, registered read
  track_lane_t out_buffer[2][OutSlots][NumOutLinks];

  for (genvar egress = 0; egress < NumEgress; egress++) begin : g_read
    always @(posedge clk) begin
      for (int link = 0; link < NumOutLinks; link++) begin
        merge_egress_track[egress][link] <=
            out_buffer[egress_rd_parity[egress]][egress_rd_slot[egress]][link];
      end
    end
  end

  int cycle = 0;
  int next_id = 0;
  int event_count[NumDuts] = '{0, 0};
  int last_start[NumDuts] = '{0, 0};
  vertex_event plan[NumDuts][$];
  vertex_event running[NumDuts][$];
  vertex_event egress_plan[$];
  vertex_event framing[$];
  vertex_result_t result_model[NumDuts][2];
  cfg_t held_cfg[NumDuts];
  int held_until[NumDuts] = '{-1, -1};
  event_desc_t held_desc;
  int desc_until = -1;
  int reset_from = -1;
  int reset_to = -1;
  int flush_at = -1;

  int unsigned cases[string];
  int primary_flags = 0;
  int pileup_flags = 0;
  int track_words = 0;

  function automatic void count(string name);
    if (cases.exists(name)) cases[name]++;
    else cases[name] = 1;
  endfunction

  function automatic int hits(string name);
    return cases.exists(name) ? cases[name] : 0;
  endfunction

  function automatic string show(vertex_result_t result);
    return $sformatf("found %0d bin %0d window %0d", result.found, result.bin, result.window);
  endfunction

  function automatic vertex_event new_event(int dut, cfg_t cfg, string label);
    vertex_event ev = new(next_id, event_count[dut], FillOf[dut] * NumOutLinks, cfg, label);
    next_id++;
    event_count[dut]++;
    return ev;
  endfunction

  function automatic int next_start(int dut);
    int start = last_start[dut] + spacing_of(dut);
    return start > cycle + 2 ? start : cycle + 2;
  endfunction

  function automatic void schedule(int dut, vertex_event ev, int start);
    ev.finish();
    ev.start = start;
    last_start[dut] = start;
    plan[dut].push_back(ev);
  endfunction

  function automatic void schedule_next(int dut, vertex_event ev);
    schedule(dut, ev, next_start(dut));
  endfunction

  function automatic void expect_setup(bit condition, string what, vertex_event ev);
    if (!condition) $fatal(1, "setup: %s, event %0d gives %s", what, ev.id, show(ev.expected));
  endfunction

  // case classes of one event, counted when it starts
  function automatic void classify(int dut, vertex_event ev);
    int histogram[Bins];
    int best;
    int ties = 0;
    count({"label ", ev.label});
    count($sformatf("events of parity %0d", ev.index[0]));
    vertex_model::histogram_of(ev.cfg, ev.entries, histogram);
    foreach (histogram[bin]) begin
      if (histogram[bin] == BinMax) count("saturated bin");
    end
    if (!ev.expected.found) begin
      count("untagged event");
      return;
    end
    best = vertex_model::window_sum(histogram, int'(ev.expected.bin));
    for (int bin = int'(ev.expected.bin) + 2; bin < Bins; bin++) begin
      if (vertex_model::window_sum(histogram, bin) == best) ties++;
    end
    if (ties > 0) count("tie at a separate bin");
    if (best == 0) count("tagged with all weights zero");
    if (ev.expected.bin == 0) count("vertex bin 0");
    if (ev.expected.bin == Bins - 2) count("vertex bin 254");
    if (ev.expected.window == 0) count("window 0");
    if (ev.expected.window >= 128) count("window of 128 or more");
    if (dut == Long) count("long fill");
  endfunction

  // expected words of one egress in this cycle
  function automatic void expected_tx(int egress, output logic [NumOutLinks-1:0] valid,
                                      output logic [NumOutLinks-1:0] ctrl,
                                      output logic [NumOutLinks-1:0][WordWidth-1:0] data,
                                      output bit trailer, output vertex_event source);
    valid = '0;
    ctrl = '0;
    data = '0;
    trailer = 1'b0;
    source = null;
    foreach (framing[n]) begin
      vertex_event ev = framing[n];
      int offset = cycle - ev.start;
      if (offset < HeaderAt || offset > TrailerAt || (ev.cut >= 0 && cycle > ev.cut)) continue;
      source = ev;
      valid  = '1;
      if (offset == HeaderAt) begin
        ctrl = '1;
        for (int link = 0; link < NumOutLinks; link++) data[link] = ev.header(egress == 0);
      end else if (offset == TrailerAt) begin
        ctrl = '1;
        trailer = 1'b1;
      end else begin
        for (int link = 0; link < NumOutLinks; link++) begin
          data[link] = ev.track_word(ev.ranked[offset-HeaderAt-1][link], egress == 0);
        end
      end
    end
  endfunction

  function automatic void check_outputs();
    for (int dut = 0; dut < NumDuts; dut++) begin
      for (int parity = 0; parity < 2; parity++) begin
        if (vertex_result[dut][parity] !== result_model[dut][parity]) begin
          $display("cycle %0d dut %0d parity %0d", cycle, dut, parity);
          $display("  seen     %s", show(vertex_result[dut][parity]));
          $display("  expected %s", show(result_model[dut][parity]));
          $fatal(1, "vertex result mismatch");
        end
      end
    end

    for (int egress = 0; egress < NumEgress; egress++) begin
      logic [NumOutLinks-1:0] valid;
      logic [NumOutLinks-1:0] ctrl;
      logic [NumOutLinks-1:0][WordWidth-1:0] data;
      bit trailer;
      vertex_event source;
      expected_tx(egress, valid, ctrl, data, trailer, source);
      for (int link = 0; link < NumOutLinks; link++) begin
        bit match;
        if (trailer) begin
          out_trailer_t word = out_trailer_t'(tx_data[egress][link]);
          match = word.kind == KindTrailer && word.reserved_hi == '0 && word.reserved_mid == '0 &&
              word.event_tracks == source.summary.event_tracks &&
              word.link_tracks == source.summary.link_tracks[link];
        end else begin
          match = tx_data[egress][link] === data[link];
        end
        if (tx_valid[egress][link] !== valid[link] || tx_ctrl[egress][link] !== ctrl[link] || !match)
        begin
          $display("cycle %0d egress %0d link %0d, event %0d (%s)", cycle, egress, link,
                   source == null ? -1 : source.id, source == null ? "idle" : source.label);
          $display("  seen     valid %0d ctrl %0d data %h", tx_valid[egress][link],
                   tx_ctrl[egress][link], tx_data[egress][link]);
          $display("  expected valid %0d ctrl %0d data %h%s", valid[link], ctrl[link], data[link],
                   trailer ? " (trailer, counts only)" : "");
          if (source != null) $display("  vertex %s", show(source.expected));
          $fatal(1, "egress word mismatch");
        end
        if (egress == 0 && valid[link] && !ctrl[link] && data[link][WordWidth-1]) begin
          track_word_t word = track_word_t'(data[link]);
          track_words++;
          if (word.vertex) primary_flags++;
          else pileup_flags++;
        end
      end
    end
  endfunction

  // a flush drops every pulse after its cycle, and the pulses in its cycle do nothing
  function automatic void apply_flush();
    int f = cycle;
    count("flush");
    for (int dut = 0; dut < NumDuts; dut++) begin
      while (plan[dut].size() > 0 && plan[dut][$].start > f) void'(plan[dut].pop_back());
      foreach (plan[dut][n]) begin
        if (plan[dut][n].start == f) begin
          plan[dut][n].dropped = 1'b1;
          plan[dut][n].cut = f;
        end
      end
      foreach (running[dut][n]) begin
        vertex_event ev = running[dut][n];
        if (ev.start + result_at(dut) - 1 >= f) begin
          ev.dropped = 1'b1;
          ev.cut = f + 1;
        end
      end
      if (plan[dut].size() > 0) last_start[dut] = plan[dut][$].start;
    end
    for (int n = egress_plan.size() - 1; n >= 0; n--) begin
      if (egress_plan[n].start + EgressStart > f) egress_plan.delete(n);
      else if (egress_plan[n].start + EgressStart == f) egress_plan[n].dropped = 1'b1;
    end
    foreach (framing[n]) framing[n].cut = f;
  endfunction

  function automatic void apply_reset();
    count("reset");
    for (int dut = 0; dut < NumDuts; dut++) begin
      while (plan[dut].size() > 0 && plan[dut][0].start < reset_to) void'(plan[dut].pop_front());
      running[dut].delete();
      result_model[dut][0] = '0;
      result_model[dut][1] = '0;
    end
    egress_plan.delete();
    framing.delete();
  endfunction

  // The checks and the inputs of a cycle run at the falling edge from one call
  // site, and the tests wait for rising edges. Verilator inlines a task at each
  // call site, so a step that did this work itself was compiled many times over.
  function automatic void next_cycle();
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog at cycle %0d", cycle);

    // results due in this cycle
    for (int dut = 0; dut < NumDuts; dut++) begin
      for (int n = running[dut].size() - 1; n >= 0; n--) begin
        vertex_event ev = running[dut][n];
        if (cycle == ev.start + result_at(dut) && !ev.dropped) begin
          result_model[dut][ev.index[0]] = ev.expected;
        end
        if (cycle >= ev.start + result_at(dut)) running[dut].delete(n);
      end
    end
    for (int n = framing.size() - 1; n >= 0; n--) begin
      if (cycle > framing[n].start + TrailerAt) framing.delete(n);
    end

    check_outputs();

    rst_ni  = !(cycle >= reset_from && cycle < reset_to);
    flush_i = cycle == flush_at;
    if (cycle == reset_from) apply_reset();
    if (flush_i) apply_flush();

    // unit inputs, noise outside the held configuration and the fill window
    for (int dut = 0; dut < NumDuts; dut++) begin
      sched_rank[dut] = '0;
      sched_rank_cfg[dut] = cycle <= held_until[dut] ? held_cfg[dut] : random_cfg();
      for (int lane = 0; lane < NumOutLinks; lane++) begin
        merge_vertex_track[dut][lane] = '{
            valid: 1'b0,
            qpt: QptWidth'($urandom),
            z0: Z0Width'($urandom)
        };
      end
      if (plan[dut].size() > 0 && plan[dut][0].start == cycle) begin
        vertex_event ev = plan[dut].pop_front();
        sched_rank[dut] = '{start: 1'b1, index: ev.index};
        sched_rank_cfg[dut] = ev.cfg;
        held_cfg[dut] = ev.cfg;
        held_until[dut] = cycle + hold_of(dut) - 1;
        running[dut].push_back(ev);
        if (!ev.dropped) begin
          classify(dut, ev);
          if (dut == Short) egress_plan.push_back(ev);
        end
      end
      foreach (running[dut][n]) begin
        vertex_event ev = running[dut][n];
        int fill_cycle = cycle - ev.start - 1;
        if (fill_cycle < 0 || fill_cycle >= FillOf[dut] || (ev.cut >= 0 && cycle > ev.cut))
          continue;
        for (int lane = 0; lane < NumOutLinks; lane++) begin
          track_t track = ev.entries[NumOutLinks*fill_cycle+lane].track;
          merge_vertex_track[dut][lane] = '{valid: track.valid, qpt: track.qpt, z0: track.z0};
        end
      end
    end

    // egress inputs
    sched_egress = '0;
    sched_egress_desc = cycle <= desc_until ? held_desc : random_desc();
    for (int n = egress_plan.size() - 1; n >= 0; n--) begin
      vertex_event ev = egress_plan[n];
      if (cycle == ev.start + 1) begin
        out_buffer[ev.index[0]] = ev.ranked;
        merge_egress_summary[ev.index[0]] = ev.summary;
      end
      if (cycle == ev.start + EgressStart) begin
        sched_egress = '{start: 1'b1, index: ev.index};
        sched_egress_desc = ev.desc;
        held_desc = ev.desc;
        desc_until = cycle + Period - 1;
        if (!ev.dropped) framing.push_back(ev);
        egress_plan.delete(n);
      end
    end
  endfunction

  always @(negedge clk) next_cycle();

  task automatic step();
    @(posedge clk);
  endtask

  function automatic bit idle();
    bit busy = egress_plan.size() > 0 || framing.size() > 0;
    for (int dut = 0; dut < NumDuts; dut++) busy |= plan[dut].size() > 0 || running[dut].size() > 0;
    return !busy;
  endfunction

  task automatic run_until_idle();
    while (!idle()) step();
    repeat (2) step();
  endtask

  function automatic cfg_t window_cfg(int window);
    cfg_t cfg = random_cfg();
    cfg.vertex_window = 8'(window);
    return cfg;
  endfunction

  function automatic int small_window();
    int draw = $urandom_range(99);
    if (draw < 70) return $urandom_range(8);
    if (draw < 90) return $urandom_range(9, 40);
    return $urandom_range(41, 255);
  endfunction

  // distinct weight indices
  function automatic void pick_indices(int count, output int indices[$]);
    indices.delete();
    while (indices.size() < count) begin
      int index = $urandom_range(TopWeightIndex);
      bit seen = 1'b0;
      foreach (indices[n]) seen |= indices[n] == index;
      if (!seen) indices.push_back(index);
    end
  endfunction

  function automatic int distance(int a, int b);
    return a > b ? a - b : b - a;
  endfunction

  // each weight index against a reference track of equal, lower and higher weight
  task automatic test_weights();
    for (int index = 0; index < NumWeights; index++) begin
      for (int variant = 0; variant < 3; variant++) begin
        int indices[$];
        int other;
        int zero_index;
        int weight = $urandom_range(1, WeightMax - 1);
        int probe_bin = $urandom_range(1, Bins - 2);
        int reference_bin;
        int winner;
        cfg_t cfg = window_cfg($urandom_range(3));
        vertex_event ev;
        do pick_indices(2, indices); while (indices[0] == index || indices[1] == index);
        other = indices[0];
        zero_index = indices[1];
        do
        reference_bin = $urandom_range(1, Bins - 2);
        while (distance(
            reference_bin, probe_bin
        ) < 4);
        cfg.vertex_weight[index] = 8'(weight);
        cfg.vertex_weight[other] = 8'(weight + variant - 1);
        cfg.vertex_weight[zero_index] = '0;
        ev = new_event(Short, cfg, "weight table");
        ev.put_any(qpt_of_index(index), z0_of_bin(probe_bin));
        ev.put_any(qpt_of_index(other), z0_of_bin(reference_bin));
        repeat ($urandom_range(20)) ev.stack(1, zero_index, $urandom_range(Bins - 1));
        schedule_next(Short, ev);
        case (variant)
          0: winner = probe_bin;
          1: winner = probe_bin < reference_bin ? probe_bin : reference_bin;
          default: winner = reference_bin;
        endcase
        expect_setup(ev.expected.found && int'(ev.expected.bin) == winner - 1,
                     "weight probe decides the vertex", ev);
      end
    end
    run_until_idle();
  endtask

  // z0 at both edges of the bins around the window bounds, with weight 0 so that
  // the vertex stays put
  task automatic test_bins();
    for (int n = 0; n < 48; n++) begin
      int indices[$];
      int window = n % 4 == 0 ? 0 : n % 4 == 1 ? 1 : $urandom_range(2, 12);
      int vertex;
      cfg_t cfg;
      vertex_event ev;
      if (n % 12 == 5) window = $urandom_range(100, 255);
      case (n % 6)
        0: vertex = 0;
        1: vertex = Bins - 2;
        default: vertex = $urandom_range(1, Bins - 3);
      endcase
      pick_indices(3, indices);
      cfg = window_cfg(window);
      cfg.vertex_weight[indices[0]] = 8'($urandom_range(150, WeightMax));
      cfg.vertex_weight[indices[1]] = 8'($urandom_range(1, 100));
      cfg.vertex_weight[indices[2]] = '0;
      ev = new_event(Short, cfg, "bin edges");
      ev.stack($urandom_range(1, 3), indices[0], vertex);
      ev.stack(1, indices[1], vertex + 1);
      for (int bound = -1; bound <= 0; bound++) begin
        int targets[4] = '{
            vertex - window + bound,
            vertex + window - bound,
            vertex + bound,
            vertex + 1 - bound
        };
        foreach (targets[k]) begin
          if (targets[k] < 0 || targets[k] >= Bins) continue;
          ev.put_any(qpt_of_index(indices[2]), 8 * targets[k] + Z0Min);
          ev.put_any(qpt_of_index(indices[2]), 8 * targets[k] + Z0Min + 7);
        end
      end
      if (n % 8 == 2) begin
        ev.put_any(qpt_of_index(indices[2]), Z0Min);
        ev.put_any(qpt_of_index(indices[2]), Z0Max);
      end
      repeat (12) ev.put_any(qpt_of_index(indices[2]), $urandom_range(Z0Max - Z0Min) + Z0Min);
      schedule_next(Short, ev);
      expect_setup(int'(ev.expected.bin) == vertex, "bin edge event keeps its vertex", ev);
    end
    run_until_idle();
  endtask

  // tracks in the first and last bins, where the window runs off the range
  task automatic test_range_ends();
    int ends[8] = '{0, 1, 2, 3, Bins - 4, Bins - 3, Bins - 2, Bins - 1};
    for (int mirror = 0; mirror < 2; mirror++) begin
      int indices[$];
      cfg_t cfg = window_cfg($urandom_range(2));
      vertex_event ev;
      pick_indices(3, indices);
      cfg.vertex_weight[indices[0]] = 8'd50;
      cfg.vertex_weight[indices[1]] = 8'd30;
      cfg.vertex_weight[indices[2]] = 8'd45;
      ev = new_event(Short, cfg, "range ends");
      ev.stack(1, indices[0], mirror == 0 ? Bins - 1 : 0);
      ev.stack(1, indices[1], mirror == 0 ? 0 : Bins - 1);
      ev.stack(1, indices[2], Bins / 2);
      schedule_next(Short, ev);
      expect_setup(int'(ev.expected.bin) == (mirror == 0 ? Bins - 2 : 0),
                   "bins outside the range count as zero", ev);
    end
    for (int n = 0; n < 40; n++) begin
      cfg_t cfg = window_cfg(small_window());
      vertex_event ev = new_event(Short, cfg, "range ends");
      repeat ($urandom_range(
          1, 12
      )) begin
        ev.put_any($urandom_range(QptMax - QptMin) + QptMin, z0_of_bin(ends[$urandom_range(7)]));
      end
      if (n % 3 == 0) ev.put_any($urandom_range(QptMax - QptMin) + QptMin, z0_of_bin(Bins / 2));
      schedule_next(Short, ev);
    end
    run_until_idle();
  endtask

  // equal window sums at separate bins, plateaus and all-zero weights
  task automatic test_ties();
    for (int n = 0; n < 40; n++) begin
      int indices[$];
      cfg_t cfg = window_cfg(small_window());
      vertex_event ev;
      int kind = n % 4;
      pick_indices(2, indices);
      if (kind == 2) cfg.vertex_weight = '0;
      ev = new_event(Short, cfg, "ties");
      case (kind)
        0: begin
          int clusters = $urandom_range(2, 4);
          int size = $urandom_range(1, 6);
          int targets[$];
          while (targets.size() < clusters) begin
            int bin = $urandom_range(Bins - 1);
            bit near = 1'b0;
            foreach (targets[k]) near |= distance(targets[k], bin) < 4;
            if (!near) targets.push_back(bin);
          end
          foreach (targets[k]) ev.stack(size, indices[0], targets[k]);
        end
        1: begin
          int length = $urandom_range(2, 6);
          int first = $urandom_range(Bins - length);
          for (int bin = first; bin < first + length; bin++) ev.stack(1, indices[0], bin);
        end
        2: begin
          repeat ($urandom_range(
              1, 40
          )) begin
            ev.put_any($urandom_range(QptMax - QptMin) + QptMin, $urandom_range(Z0Max - Z0Min
                       ) + Z0Min);
          end
        end
        default: begin
          int a = $urandom_range(1, Bins - 3);
          int b;
          do b = $urandom_range(1, Bins - 2); while (distance(a, b) < 5);
          ev.stack(1, indices[0], a);
          ev.stack(1, indices[1], a + 1);
          ev.stack(1, indices[0], b);
          ev.stack(1, indices[1], b);
        end
      endcase
      schedule_next(Short, ev);
    end
    run_until_idle();
  endtask

  // events without tracks after tagged ones of the same parity, and events whose
  // tracks all weigh zero
  task automatic test_untagged();
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < 6; n++) begin
        cfg_t cfg = window_cfg(small_window());
        vertex_event ev;
        if (n == 5) cfg.vertex_weight = '0;
        ev = new_event(Short, cfg, n == 5 ? "zero weights" : "untagged");
        if (n == 0 || n == 2 || n == 5) begin
          repeat ($urandom_range(
              1, 30
          )) begin
            ev.put_any($urandom_range(QptMax - QptMin) + QptMin, $urandom_range(Z0Max - Z0Min
                       ) + Z0Min);
          end
        end
        schedule(Short, ev, next_start(Short) + (round % 2) * $urandom_range(Period));
        expect_setup(ev.expected.found == (n == 0 || n == 2 || n == 5), "tag follows the tracks",
                     ev);
      end
    end
    run_until_idle();
  endtask

  // one bin written by four lanes in a cycle and by one lane in consecutive
  // cycles, against a second bin of one weight more, equal or one less
  task automatic test_one_bin();
    for (int n = 0; n < 24; n++) begin
      int indices[$];
      int layout = n % 4;
      int delta = (n / 4) % 3 - 1;
      int weight = $urandom_range(1, WeightMax - 1);
      int a = $urandom_range(1, Bins - 2);
      int b;
      int half = MaxTracks / 2;
      cfg_t cfg = window_cfg(small_window());
      vertex_event ev;
      do b = $urandom_range(1, Bins - 2); while (distance(a, b) < 4);
      pick_indices(2, indices);
      cfg.vertex_weight[indices[0]] = 8'(weight);
      cfg.vertex_weight[indices[1]] = 8'(weight + delta);
      ev = new_event(Short, cfg, "one bin");
      for (int k = 0; k < MaxTracks; k++) begin
        int address;
        bit to_b;
        case (layout)
          0: begin
            address = k;
            to_b = k >= half;
          end
          1: begin
            address = k;
            to_b = k % NumOutLinks >= NumOutLinks / 2;
          end
          2: begin
            address = k;
            to_b = (k / NumOutLinks) % 2 == 1;
          end
          default: begin
            address = ev.free_address();
            to_b = k >= half;
          end
        endcase
        if (to_b && k == MaxTracks - 1) begin
          ev.put(address, qpt_of_index(indices[1]), z0_of_bin(b));
        end else begin
          ev.put(address, qpt_of_index(indices[0]), z0_of_bin(to_b ? b : a));
        end
      end
      schedule_next(Short, ev);
      if (delta > 0) expect_setup(int'(ev.expected.bin) == b - 1, "one more wins", ev);
      if (delta < 0) expect_setup(int'(ev.expected.bin) == a - 1, "one less loses", ev);
    end

    // every track in one bin at the largest weight
    for (int n = 0; n < 4; n++) begin
      cfg_t cfg = window_cfg(small_window());
      vertex_event ev;
      int bin = n == 0 ? 0 : n == 1 ? Bins - 1 : $urandom_range(Bins - 1);
      for (int index = 0; index < NumWeights; index++) cfg.vertex_weight[index] = 8'(WeightMax);
      ev = new_event(Short, cfg, "all tracks in one bin");
      for (int address = 0; address < MaxTracks; address++) begin
        ev.put(address, $urandom_range(QptMax - QptMin) + QptMin, z0_of_bin(bin));
      end
      schedule_next(Short, ev);
    end

    // empty entries in the bin of kept tracks, below and above them in the lanes
    for (int n = 0; n < 8; n++) begin
      cfg_t cfg = window_cfg(small_window());
      vertex_event ev;
      int bin = $urandom_range(1, Bins - 2);
      ev = new_event(Short, cfg, "empty entries in a kept bin");
      for (int address = 0; address < MaxTracks; address++) begin
        if (address % 2 == n % 2 || $urandom_range(2) == 0) begin
          ev.put(address, $urandom_range(QptMax - QptMin) + QptMin, z0_of_bin(bin));
        end else begin
          ev.entries[address].track.z0 = Z0Width'(z0_of_bin(bin));
        end
      end
      schedule_next(Short, ev);
    end
    run_until_idle();
  endtask

  // A kept track and its dropped duplicate (same q/pt and z0, valid bit low) in
  // two lanes of one cycle, entries 4 and 5 first, against a lone track in
  // another bin whose weight is one above or one below. The kept track alone
  // decides the vertex, and a merge that counted the dropped copy, or let it
  // hide the kept lane, would move the vertex and the flags.
  task automatic test_lane_duplicates();
    int pairs[4][2] = '{'{0, 1}, '{1, 2}, '{2, 3}, '{0, 3}};
    for (int n = 0; n < 16; n++) begin
      int indices[$];
      int weight = $urandom_range(2, WeightMax - 1);
      bit kept_low = n % 2 == 0;
      int low = pairs[(n/2)%4][0];
      int high = pairs[(n/2)%4][1];
      int group = n < 2 ? 1 : $urandom_range(FillOf[Short] - 1);
      int kept_address = NumOutLinks * group + (kept_low ? low : high);
      int copy_address = NumOutLinks * group + (kept_low ? high : low);
      int p = $urandom_range(1, Bins - 2);
      int q;
      int qpt;
      int z0;
      int other;
      cfg_t cfg = window_cfg($urandom_range(2));
      track_lane_t copy;
      vertex_event ev;
      do q = $urandom_range(1, Bins - 2); while (distance(p, q) < 4);
      pick_indices(2, indices);
      cfg.vertex_weight[indices[0]] = 8'(weight);
      cfg.vertex_weight[indices[1]] = 8'(kept_low ? weight + 1 : weight - 1);
      ev = new_event(Short, cfg, "dropped duplicate beside its kept track");
      qpt = qpt_of_index(indices[0]);
      z0 = z0_of_bin(p);
      ev.put(kept_address, qpt, z0);
      copy = vertex_event::random_entry(1'b0);
      copy.track.qpt = QptWidth'(qpt);
      copy.track.z0 = Z0Width'(z0);
      ev.entries[copy_address] = copy;
      do other = ev.free_address(); while (other == copy_address);
      ev.put(other, qpt_of_index(indices[1]), z0_of_bin(q));
      schedule_next(Short, ev);
      expect_setup(ev.expected.found && int'(ev.expected.bin) == (kept_low ? q : p) - 1,
                   "the kept track alone decides the vertex", ev);
    end
    run_until_idle();
  endtask

  // the same tracks under two configurations that favour different bins,
  // back to back and with gaps
  task automatic test_config_changes();
    int indices[$];
    int p = $urandom_range(1, Bins / 2 - 1);
    int q = $urandom_range(Bins / 2 + 1, Bins - 2);
    int qpts[$];
    int z0s[$];
    pick_indices(3, indices);
    for (int k = 0; k < 3; k++) begin
      qpts.push_back(qpt_of_index(indices[0]));
      z0s.push_back(z0_of_bin(p));
      qpts.push_back(qpt_of_index(indices[1]));
      z0s.push_back(z0_of_bin(q));
    end
    repeat (8) begin
      qpts.push_back(qpt_of_index(indices[2]));
      z0s.push_back($urandom_range(Z0Max - Z0Min) + Z0Min);
    end
    for (int n = 0; n < 16; n++) begin
      cfg_t cfg = window_cfg(n % 2 == 0 ? 0 : 20 + n);
      vertex_event ev;
      int favoured = n % 2 == 0 ? indices[0] : indices[1];
      for (int index = 0; index < NumWeights; index++) begin
        cfg.vertex_weight[index] = 8'($urandom_range(0, 3));
      end
      cfg.vertex_weight[favoured] = 8'd200;
      cfg.vertex_weight[indices[2]] = '0;
      ev = new_event(Short, cfg, "configuration change");
      for (int k = 0; k < qpts.size(); k++) ev.put(3 * k + n % 3, qpts[k], z0s[k]);
      schedule(Short, ev, next_start(Short) + (n >= 8 ? $urandom_range(1, Period) : 0));
      expect_setup(int'(ev.expected.bin) == (n % 2 == 0 ? p : q) - 1, "the configuration decides",
                   ev);
    end
    run_until_idle();
  endtask

  // a saturated bin against a three-bin cluster of 65535 and one more or one less
  task automatic test_saturation();
    for (int n = 0; n < 6; n++) begin
      int indices[$];
      int delta = n % 3 - 1;
      int a = $urandom_range(1, Bins - 2);
      int b;
      cfg_t cfg = window_cfg(small_window());
      vertex_event ev;
      do b = $urandom_range(2, Bins - 3); while (distance(a, b) < 5);
      pick_indices(3, indices);
      cfg.vertex_weight[indices[0]] = 8'(WeightMax);
      cfg.vertex_weight[indices[1]] = 8'(WeightMax - 1);
      cfg.vertex_weight[indices[2]] = 8'd1;
      ev = new_event(Long, cfg, "saturation");
      ev.stack(BinMax / WeightMax + 1 + n / 3, indices[0], a);
      for (int k = 0; k < BinMax / WeightMax; k++) begin
        int index = (delta < 0 && k == 0) ? indices[1] : indices[0];
        ev.put_any(qpt_of_index(index), z0_of_bin(b - 1 + k % 3));
      end
      if (delta > 0) ev.stack(1, indices[2], b + 1);
      schedule_next(Long, ev);
      case (delta)
        1: expect_setup(int'(ev.expected.bin) == b, "cluster of 65536 beats the saturated bin", ev);
        0: expect_setup(int'(ev.expected.bin) == (a - 1 < b ? a - 1 : b), "tie at 65535", ev);
        default: expect_setup(int'(ev.expected.bin) == a - 1, "saturated bin wins", ev);
      endcase
    end

    // every lane full in one bin, four times the saturation
    begin
      cfg_t cfg = window_cfg(small_window());
      vertex_event ev;
      int bin = $urandom_range(Bins - 1);
      for (int index = 0; index < NumWeights; index++) cfg.vertex_weight[index] = 8'(WeightMax);
      ev = new_event(Long, cfg, "saturation");
      for (int address = 0; address < ev.size(); address++) begin
        ev.put(address, $urandom_range(QptMax - QptMin) + QptMin, z0_of_bin(bin));
      end
      schedule_next(Long, ev);
    end
    test_random(Long, 3, 50);
    run_until_idle();
  endtask

  function automatic vertex_event random_event(int dut);
    cfg_t cfg = window_cfg(small_window());
    vertex_event ev;
    int tracks;
    int centre = $urandom_range(Z0Max - Z0Min) + Z0Min;
    int spread = $urandom_range(1, 64);
    int share = $urandom_range(100);
    case ($urandom_range(
        3
    ))
      0: cfg.vertex_weight = CfgReset.vertex_weight;
      1:
      for (int index = 0; index < NumWeights; index++)
      cfg.vertex_weight[index] = 8'($urandom_range(3));
      default: ;
    endcase
    ev = new_event(dut, cfg, "random");
    tracks = $urandom_range(9) == 0 ? 0 : $urandom_range(1, ev.size());
    repeat (tracks) begin
      int z0;
      if ($urandom_range(99) < share) begin
        z0 = centre + int'($urandom_range(2 * spread)) - spread + int'($urandom_range(2 * spread)) -
            spread;
        if (z0 < Z0Min) z0 = Z0Min;
        if (z0 > Z0Max) z0 = Z0Max;
      end else begin
        z0 = $urandom_range(Z0Max - Z0Min) + Z0Min;
      end
      ev.put_any($urandom_range(QptMax - QptMin) + QptMin, z0);
    end
    return ev;
  endfunction

  task automatic test_random(int dut, int events, int gap_percent);
    for (int n = 0; n < events; n++) begin
      vertex_event ev = random_event(dut);
      int gap = 0;
      if ($urandom_range(99) < gap_percent) gap = $urandom_range(2 * Period);
      schedule(dut, ev, next_start(dut) + gap);
    end
    run_until_idle();
  endtask

  // flush at every phase of an event: in the fill, at the snapshot, in the
  // search, at the result write and in the egress frame
  task automatic test_flush();
    int offsets[$] = '{1, 5, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 60, 73};
    foreach (offsets[k]) begin
      int first;
      for (int n = 0; n < 4; n++) begin
        vertex_event ev = random_event(Short);
        schedule_next(Short, ev);
        if (n == 0) first = ev.start;
      end
      flush_at = first + Period + offsets[k];
      while (cycle < flush_at) step();
      repeat ($urandom_range(1, 2 * Period)) step();
      flush_at = -1;
      for (int n = 0; n < 3; n++) begin
        vertex_event ev = random_event(Short);
        schedule(Short, ev, next_start(Short) + (n == 0 ? $urandom_range(Period) : 0));
      end
      run_until_idle();
    end
  endtask

  // reset in mid-traffic, then an event whose start pulse is in the first cycle
  // out of reset
  task automatic test_reset();
    for (int k = 0; k < 4; k++) begin
      int first;
      for (int n = 0; n < 3; n++) begin
        vertex_event ev = random_event(Short);
        schedule_next(Short, ev);
        if (n == 0) first = ev.start;
      end
      reset_from = first + $urandom_range(20, 3 * Period);
      reset_to   = reset_from + $urandom_range(1, 6);
      while (cycle < reset_to - 2) step();
      plan[Short].delete();
      last_start[Short] = reset_to - Period;
      for (int n = 0; n < 3; n++) schedule_next(Short, random_event(Short));
      run_until_idle();
    end
  endtask

  function automatic void summary();
    string line = "  directed";
    $display(
        "vertex: %0d events (parity 0/1 %0d/%0d, long fill %0d), %0d track words, %0d primary, %0d pile-up",
        next_id, hits("events of parity 0"), hits("events of parity 1"), hits("long fill"),
        track_words, primary_flags, pileup_flags);
    $display("  untagged %0d, all weights zero %0d, ties at a separate bin %0d, saturated bins %0d",
             hits("untagged event"), hits("tagged with all weights zero"), hits(
             "tie at a separate bin"), hits("saturated bin"));
    $display("  vertex bin 0/254 %0d/%0d, window 0 %0d, window of 128 or more %0d", hits(
             "vertex bin 0"), hits("vertex bin 254"), hits("window 0"), hits(
             "window of 128 or more"));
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
    sched_egress = '0;
    sched_egress_desc = '0;
    merge_egress_summary = '0;
    foreach (out_buffer[parity, slot, link]) out_buffer[parity][slot][link] = '0;
    for (int dut = 0; dut < NumDuts; dut++) begin
      sched_rank[dut] = '0;
      sched_rank_cfg[dut] = CfgReset;
      merge_vertex_track[dut] = '0;
      result_model[dut][0] = '0;
      result_model[dut][1] = '0;
    end
    reset_from = 0;
    reset_to   = 3;
    repeat (5) step();
    last_start[Short] = cycle;
    last_start[Long]  = cycle;

    test_lane_duplicates();
    test_weights();
    test_bins();
    test_range_ends();
    test_ties();
    test_untagged();
    test_one_bin();
    test_config_changes();
    test_saturation();
    test_random(Short, 150, 0);
    test_random(Short, 60, 40);
    test_flush();
    test_reset();

    summary();
    if (hits(
            "saturated bin"
        ) == 0 || hits(
            "tie at a separate bin"
        ) == 0 || primary_flags == 0 || pileup_flags == 0 || hits(
            "untagged event"
        ) == 0) begin
      $fatal(1, "a directed case was not reached");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
