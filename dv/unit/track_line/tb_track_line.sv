module tb_track_line;
  import bht_pkg::*;
  import track_line_tb_pkg::*;

  localparam int Watchdog = 100000;
  localparam int NumDuts = 2;
  localparam int PipeOf[NumDuts] = '{0, NumPipes - 1};

  typedef struct {
    track_lane_t lane;
    bit reject;
  } expect_t;

  logic clk = 1'b0;
  logic rst_ni;
  logic flush_i;
  sched_t sched_track;
  cfg_t sched_track_cfg;
  logic [NumDuts-1:0][1:0] rd_parity;
  logic [NumDuts-1:0][1:0][3:0] rd_cand;
  assoc_cand_t [NumDuts-1:0][1:0] rd_data;
  track_lane_t [NumDuts-1:0] line_track;
  logic [NumDuts-1:0] line_reject;

  bht_track_line #(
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
      .line_merge_track_o     (line_track[0]),
      .line_reg_reject_o      (line_reject[0])
  );

  bht_track_line #(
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
      .line_merge_track_o     (line_track[1]),
      .line_reg_reject_o      (line_reject[1])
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
  line_event plan[NumDuts][$];
  int plan_start[$];
  expect_t expected[NumDuts][int];
  int tracks = 0;
  int rejects = 0;
  int slots = 0;

  function automatic int last_start();
    if (plan_start.size() == 0) return cycle + 4;
    return plan_start[plan_start.size()-1];
  endfunction

  function automatic void schedule(line_event events[NumDuts], int start);
    for (int dut = 0; dut < NumDuts; dut++) plan[dut].push_back(events[dut]);
    plan_start.push_back(start);
  endfunction

  function automatic string show(track_lane_t lane);
    track_t track = lane.track;
    string ids = "";
    for (int layer = NumLayers - 1; layer >= 0; layer--) begin
      ids = {ids, $sformatf(" %0d.%0d", lane.stub_id[layer].link, lane.stub_id[layer].index)};
    end
    return $sformatf(
        "s%0d k%0d v%0d qpt %0d phi0 %0d tanl %0d z0 %0d mask %h q%0d n%0d ids%s",
        lane.sector,
        lane.cand,
        track.valid,
        track.qpt,
        track.phi0,
        track.tanl,
        track.z0,
        track.mask,
        track.quality,
        track.count,
        ids
    );
  endfunction

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog at cycle %0d", cycle);

    // outputs of this cycle
    for (int dut = 0; dut < NumDuts; dut++) begin
      if (expected[dut].exists(cycle)) begin
        expect_t want = expected[dut][cycle];
        expected[dut].delete(cycle);
        slots++;
        if (line_track[dut].track.valid !== want.lane.track.valid
            || line_track[dut].sector !== want.lane.sector
            || line_track[dut].cand !== want.lane.cand
            || (want.lane.track.valid && line_track[dut] !== want.lane)
            || line_reject[dut] !== want.reject) begin
          $display("cycle %0d pipe %0d", cycle, PipeOf[dut]);
          $display("  seen     %s reject %0d", show(line_track[dut]), line_reject[dut]);
          $display("  expected %s reject %0d", show(want.lane), want.reject);
          $fatal(1, "track mismatch");
        end
        tracks += int'(want.lane.track.valid);
        rejects += int'(want.reject);
      end else if (line_track[dut].track.valid !== 1'b0 || line_reject[dut] !== 1'b0) begin
        $fatal(1, "cycle %0d pipe %0d output outside its slots", cycle, PipeOf[dut]);
      end
    end

    // schedule, configuration captured at the start only
    sched_track = '0;
    flush_i = 1'b0;
    sched_track_cfg = CfgReset;
    sched_track_cfg.min_layers = 3'($urandom);
    sched_track_cfg.phi_origin = {14'($urandom), 14'($urandom)};
    if (plan_start.size() > 0 && plan_start[0] == cycle) begin
      line_event events[NumDuts];
      logic [1:0] index;
      int parity;
      for (int dut = 0; dut < NumDuts; dut++) events[dut] = plan[dut].pop_front();
      index  = events[0].index;
      parity = int'(index[0]);
      void'(plan_start.pop_front());
      sched_track = '{start: 1'b1, index: index};
      sched_track_cfg.min_layers = 3'(events[0].min_layers);
      sched_track_cfg.phi_origin = {14'(events[0].phi_origin[1]), 14'(events[0].phi_origin[0])};
      for (int dut = 0; dut < NumDuts; dut++) begin
        for (int side = 0; side < 2; side++) begin
          for (int k = 0; k < NumCands; k++) begin
            expect_t want;
            buffer[slot_of(dut, side, parity, k)] = events[dut].cands[side][k];
            line_model::predict(events[dut].cands[side][k], events[0].min_layers,
                                events[0].phi_origin[side], 2 * PipeOf[dut] + side, k, want.lane,
                                want.reject);
            expected[dut][cycle+LatLine+2*k+side] = want;
          end
        end
      end
    end
  endtask

  task automatic run_until_idle();
    int stop = last_start() + LatLine + 2 * NumCands + 4;
    while (plan_start.size() > 0 || cycle < stop) step();
    for (int dut = 0; dut < NumDuts; dut++) begin
      if (expected[dut].num() != 0) $fatal(1, "pipe %0d slots left unchecked", PipeOf[dut]);
    end
  endtask

  function automatic void new_events(output line_event events[NumDuts]);
    for (int dut = 0; dut < NumDuts; dut++) begin
      events[dut] = new(next_id, next_id % StoreSlots);
    end
    next_id++;
  endfunction

  function automatic assoc_cand_t make_cand(int row, int col, int layers[$], int z[$]);
    assoc_cand_t cand = '0;
    cand.bin = '{valid: 1'b1, row: 5'(row), col: 5'(col), mask: '1, count: 3'(layers.size())};
    foreach (layers[n]) begin
      cand.stubs[layers[n]][0] = line_event::random_stub(0);
      cand.stubs[layers[n]][0].residual = 12'($urandom);
      cand.stubs[layers[n]][0].z = 14'(z[n]);
      if (n % 2 == 1) cand.stubs[layers[n]][1] = line_event::random_stub(8000);
    end
    return cand;
  endfunction

  // checks that a directed candidate reaches the corner it is meant for
  function automatic void expect_corner(assoc_cand_t cand, int min_layers, int phi_origin, int tanl,
                                        int z0, string what);
    track_lane_t lane;
    track_t track;
    bit reject;
    line_model::predict(cand, min_layers, phi_origin, 0, 0, lane, reject);
    track = lane.track;
    if (what == "phi0 at row 0") begin
      if (track.phi0 != -16'sd3968 || track.qpt != -9'sd248) $fatal(1, "setup: %s", what);
    end else if (what == "phi0 at row 31") begin
      if (track.phi0 != 16'sd20351 || track.qpt != 9'sd248) $fatal(1, "setup: %s", what);
    end else begin
      if (int'(track.tanl) != tanl) $fatal(1, "setup: %s tanl %0d", what, int'(track.tanl));
      if (z0 != 0 && int'(track.z0) != z0) $fatal(1, "setup: %s z0 %0d", what, int'(track.z0));
    end
  endfunction

  // corner cases of the arithmetic, same candidates in both pipes
  task automatic test_directed();
    line_event events[NumDuts];
    assoc_cand_t cands[$];
    cands.push_back(make_cand(10, 12, {3}, {-700}));
    cands.push_back(make_cand(10, 12, {6}, {5000}));
    cands.push_back(make_cand(10, 12, {0}, {-5000}));
    cands.push_back(make_cand(4, 20, {0, 1}, {0, 3000}));
    cands.push_back(make_cand(4, 20, {0, 1}, {0, -3000}));
    cands.push_back(make_cand(7, 9, {5, 6}, {8000, 8010}));
    cands.push_back(make_cand(7, 9, {5, 6}, {-8000, -8010}));
    cands.push_back(make_cand(7, 9, {0, 6}, {-100, 8000}));
    cands.push_back(make_cand(0, 0, {0, 2, 4, 6}, {10, 20, 30, 40}));
    cands.push_back(make_cand(31, 31, {1, 2, 3, 4}, {-10, -20, -30, -40}));
    cands.push_back(make_cand(16, 15, {1, 3, 5}, {100, 200, 300}));
    cands.push_back(make_cand(16, 16, {1, 2, 3, 5}, {100, 200, 300, 400}));
    cands.push_back(make_cand(16, 16, {0}, {0}));
    cands[12].stubs = '0;
    cands.push_back(make_cand(3, 3, {2, 4}, {100, -100}));
    cands[13].bin.valid = 1'b0;
    expect_corner(cands[1], 1, 0, 0, 1023, "z0 saturates high");
    expect_corner(cands[2], 1, 0, 0, -1024, "z0 saturates low");
    expect_corner(cands[3], 1, 0, 2047, 0, "tanl saturates high");
    expect_corner(cands[4], 1, 0, -2048, 0, "tanl saturates low");
    expect_corner(cands[5], 1, 0, 14, 1023, "z0 saturates high with a slope");
    expect_corner(cands[7], 1, 0, 2047, -1024, "both saturate");
    expect_corner(cands[8], 1, 0, 0, 0, "phi0 at row 0");
    expect_corner(cands[9], 1, 16383, 0, 0, "phi0 at row 31");

    // min_layers 1, then 4 with the phi origins at both ends
    for (int pass = 0; pass < 3; pass++) begin
      new_events(events);
      foreach (events[dut]) begin
        events[dut].min_layers = (pass == 0) ? 1 : (pass == 1) ? 4 : 0;
        events[dut].phi_origin = (pass == 1) ? '{0, 16383} : '{16383, 0};
        foreach (cands[k]) begin
          events[dut].cands[0][k] = cands[k];
          events[dut].cands[1][k] = cands[k];
        end
      end
      schedule(events, last_start() + Period);
    end
    run_until_idle();
  endtask

  task automatic test_random(int count, int gap_percent);
    for (int n = 0; n < count; n++) begin
      line_event events[NumDuts];
      int gap = Period;
      new_events(events);
      events[0].randomize_all();
      events[1].randomize_all();
      events[1].min_layers = events[0].min_layers;
      events[1].phi_origin = events[0].phi_origin;
      if ($urandom_range(99) < gap_percent) gap += $urandom_range(2 * Period);
      schedule(events, last_start() + gap);
    end
    run_until_idle();
  endtask

  // flush drops the slots still in the pipeline
  task automatic test_flush();
    test_random(2, 0);
    begin
      line_event events[NumDuts];
      new_events(events);
      events[0].randomize_all();
      events[1].randomize_all();
      events[1].min_layers = events[0].min_layers;
      events[1].phi_origin = events[0].phi_origin;
      schedule(events, last_start() + Period);
      while (plan_start.size() > 0) step();
      repeat (12) step();
      @(negedge clk);
      cycle++;
      flush_i = 1'b1;
      sched_track = '0;
      for (int dut = 0; dut < NumDuts; dut++) expected[dut].delete();
      repeat (2 * Period) step();
    end
    test_random(3, 0);
  endtask

  // reset in mid-event, the outputs stay idle until the next start
  task automatic test_reset();
    line_event events[NumDuts];
    new_events(events);
    events[0].randomize_all();
    events[1].randomize_all();
    events[1].min_layers = events[0].min_layers;
    events[1].phi_origin = events[0].phi_origin;
    schedule(events, last_start() + Period);
    while (plan_start.size() > 0) step();
    repeat (LatLine + 5) step();
    rst_ni = 1'b0;
    for (int dut = 0; dut < NumDuts; dut++) expected[dut].delete();
    repeat (4) step();
    rst_ni = 1'b1;
    repeat (Period) step();
    test_random(3, 0);
  endtask

  initial begin
    rst_ni = 1'b0;
    flush_i = 1'b0;
    sched_track = '0;
    sched_track_cfg = CfgReset;
    foreach (buffer[n]) buffer[n] = '0;
    repeat (3) step();
    rst_ni = 1'b1;
    repeat (2) step();

    test_directed();
    test_random(40, 0);
    test_random(20, 40);
    test_flush();
    test_reset();

    $display("track line: %0d events, %0d slots, %0d tracks, %0d rejects", next_id, slots, tracks,
             rejects);
    $display("TEST PASSED");
    $finish;
  end

endmodule
