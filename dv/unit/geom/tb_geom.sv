module tb_geom;
  import bht_pkg::*;
  import geom_tb_pkg::*;

  localparam int unsigned Pair = 3;
  localparam longint MaxCycles = 100000;

  logic clk;
  logic rst_ni;
  logic flush;
  sched_t sched_geom;
  cfg_t sched_geom_cfg;
  lane_slot_t lane;
  geom_stub_t stub_out;
  logic bend_drop;
  lut_req_t lut_req;
  logic lut_ack;
  logic [WordWidth-1:0] lut_rdata;

  bht_geom #(
      .PairIndex(Pair)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .flush_i             (flush),
      .sched_geom_i        (sched_geom),
      .sched_geom_cfg_i    (sched_geom_cfg),
      .align_geom_lane_i   (lane),
      .geom_dist_stub_o    (stub_out),
      .geom_reg_bend_drop_o(bend_drop),
      .reg_geom_scrub_i    (1'b0),
      .reg_geom_lut_i      (lut_req),
      .geom_reg_lut_ack_o  (lut_ack),
      .geom_reg_lut_error_o(),
      .geom_reg_lut_rdata_o(lut_rdata),
      .geom_reg_ecc_o      (),
      .geom_reg_upset_o    ()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // register file side: one request held until its ack
  class lut_agent;
    geom_model model;
    lut_req_t request;
    bit pending;
    bit served;
    longint ack_cycle;
    bit read_due;
    logic [WordWidth-1:0] read_expected;
    logic [WordWidth-1:0] data_expected;
    int foreign_cycles;
    int acks;

    function new(geom_model reference);
      model = reference;
      request = '0;
      pending = 1'b0;
      served = 1'b0;
      read_due = 1'b0;
      foreign_cycles = 0;
      acks = 0;
    endfunction

    function void post(bit write, int index, logic [WordWidth-1:0] data);
      request = '{
          req: 1'b1,
          write: write,
          pair: 4'(Pair),
          index: 8'(index),
          wcode: {ecc_check(data), data}
      };
      pending = 1'b1;
      served = 1'b0;
    endfunction

    // a request for another pair, withdrawn after a while
    function void post_foreign();
      int pair;
      do pair = int'($urandom_range(0, NumPairs - 1)); while (pair == Pair);
      request = '{
          req: 1'b1,
          write: 1'($urandom),
          pair: 4'(pair),
          index: 8'($urandom),
          wcode: {8'($urandom), $urandom, $urandom}
      };
      foreign_cycles = int'($urandom_range(1, 40));
    endfunction

    // the table serves a request in its first free cycle
    function void drive(longint now, bit table_busy);
      if (pending && !served && !table_busy) begin
        served = 1'b1;
        ack_cycle = now + 1;
        read_expected = model.table_entry[request.index];
        if (request.write) model.table_entry[request.index] = request.wcode[WordWidth-1:0];
      end
    endfunction

    // read data follow one cycle after the acknowledge and are held until the next read
    function void check(longint now, logic ack, logic [WordWidth-1:0] rdata);
      bit expected;
      if (read_due && rdata !== data_expected) begin
        $fatal(1, "cycle %0d: read gave %h, expected %h", now, rdata, data_expected);
      end
      read_due = 1'b0;
      expected = pending && served && now == ack_cycle;
      if (ack !== expected) $fatal(1, "cycle %0d: ack %b, expected %b", now, ack, expected);
      if (expected) begin
        read_due = !request.write;
        data_expected = read_expected;
        pending = 1'b0;
        acks++;
      end
    endfunction

    // request as seen by the unit in the next cycle
    function void advance();
      if (foreign_cycles > 0) begin
        foreign_cycles--;
        if (foreign_cycles == 0) request = '0;
      end else if (!pending) begin
        request = '0;
      end
    endfunction

    function bit idle();
      return !pending && foreign_cycles == 0;
    endfunction
  endclass

  geom_model model;
  lut_agent agent;
  geom_expect_t expected[$];
  longint cycle;
  int stubs_checked;
  int drops_checked;
  int bend_tol;

  // stimulus of the next cycle
  bit next_slot;
  bit next_start;
  bit next_flush;
  bit next_reset;
  int next_tol;
  lane_slot_t next_lane;

  task automatic step();
    geom_stub_t stub;
    @(posedge clk);
    #1;
    cycle++;
    agent.advance();

    lane = next_lane;
    lane.slot = next_slot;
    if (!next_slot) lane.valid = 1'b0;
    if (next_start) begin
      bend_tol   = (next_tol >= 0) ? next_tol : int'($urandom_range(0, 255));
      sched_geom = '{start: 1'b1, index: 2'($urandom)};
    end else begin
      sched_geom = '{start: 1'b0, index: 2'($urandom)};
    end
    sched_geom_cfg.bend_tol = next_slot ? 8'(bend_tol) : 8'($urandom);
    flush = next_flush;
    rst_ni = !next_reset;

    // a reset clears the pipeline at once
    if (next_reset) begin
      geom_expect_t kept[$];
      foreach (expected[i]) if (expected[i].cycle < cycle) kept.push_back(expected[i]);
      expected = kept;
    end

    if (lane.slot && lane.valid && lane.word.valid && !flush && rst_ni) begin
      geom_expect_t item;
      item.cycle = cycle + LatGeom;
      item.drop  = !model.lookup(lane, bend_tol, stub);
      item.stub  = stub;
      expected.push_back(item);
    end
    agent.drive(cycle, lane.slot);
    lut_req = agent.request;

    // a flush drops every stub still inside the unit
    if (flush) begin
      geom_expect_t kept[$];
      foreach (expected[i]) if (expected[i].cycle <= cycle) kept.push_back(expected[i]);
      expected = kept;
    end

    @(negedge clk);
    check_outputs();
    agent.check(cycle, lut_ack, lut_rdata);
    next_slot  = 1'b0;
    next_start = 1'b0;
    next_flush = 1'b0;
    next_reset = 1'b0;
    next_tol   = -1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: cycle %0d", cycle);
  endtask

  function automatic void check_outputs();
    if (expected.size() != 0 && expected[0].cycle == cycle) begin
      geom_expect_t item = expected.pop_front();
      if (item.drop) begin
        if (bend_drop !== 1'b1 || stub_out.valid !== 1'b0) begin
          $fatal(1, "cycle %0d: expected a bend-filter drop, seen drop %b valid %b", cycle,
                 bend_drop, stub_out.valid);
        end
        drops_checked++;
      end else begin
        if (bend_drop !== 1'b0 || stub_out !== item.stub) begin
          $fatal(1, "cycle %0d: stub %p drop %b, expected %p", cycle, stub_out, bend_drop,
                 item.stub);
        end
        stubs_checked++;
      end
    end else if (stub_out.valid !== 1'b0 || bend_drop !== 1'b0) begin
      $fatal(1, "cycle %0d: output without a lookup %0d cycles earlier", cycle, LatGeom);
    end
  endfunction

  function automatic lane_slot_t random_lane(int module_limit);
    lane_slot_t value;
    value.slot = 1'b1;
    value.valid = 1'($urandom_range(0, 7) != 0);
    value.link = LinkIdWidth'(2 * Pair + $urandom_range(0, 1));
    value.index = SlotIndexWidth'($urandom_range(StubsPerFrame - 1));
    value.word = stub_word_t'({$urandom, $urandom});
    value.word.valid = 1'($urandom_range(0, 7) != 0);
    value.word.module_id = 7'($urandom_range(0, module_limit));
    return value;
  endfunction

  function automatic logic [WordWidth-1:0] random_entry();
    logic [WordWidth-1:0] entry;
    entry = {$urandom, $urandom};
    entry[63] = ($urandom_range(0, 9) != 0);
    if ($urandom_range(0, 9) == 0) entry[62:60] = 3'd7;
    return entry;
  endfunction

  // one period of lane traffic as the aligner delivers it
  task automatic run_period(int stub_percent, int module_limit);
    for (int offset = 0; offset < Period; offset++) begin
      next_slot  = offset < StubCycles;
      next_start = offset == 0;
      next_lane  = random_lane(module_limit);
      if ($urandom_range(1, 100) > stub_percent) next_lane.valid = 1'b0;
      if (agent.idle() && $urandom_range(0, 11) == 0) begin
        case ($urandom_range(
            0, 3
        ))
          0: agent.post_foreign();
          1:
          agent.post(1'b0, 128 * int'($urandom_range(0, 1)) + int'($urandom_range(0, module_limit)),
                     '0);
          default:
          agent.post(1'b1, 128 * int'($urandom_range(0, 1)) + int'($urandom_range(0, module_limit)),
                     random_entry());
        endcase
      end
      step();
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  task automatic wait_for_agent();
    while (!agent.idle()) step();
    step();
  endtask

  // hand-computed entries: phi wrap, z below zero and wrapped, clipped columns, bend filter
  task automatic test_arithmetic();
    arith_case_t cases [6];
    geom_entry_t entry;

    entry = '{
        enable: 1'b1,
        layer: 3'd3,
        radius: 12'd1000,
        phi_origin: 14'd16000,
        phi_pitch: 8'd255,
        z_origin: -14'sd8000,
        z_pitch: 6'd63,
        bend_scale: -6'sd32
    };
    cases[0] = '{133, entry, 1023, 31, -16, 255, 1'b1, 15920, -6047, 24, 31};
    cases[1] = '{133, entry, 1023, 31, -16, 0, 1'b0, 0, 0, 0, 0};
    entry = '{
        enable: 1'b1,
        layer: 3'd0,
        radius: 12'd400,
        phi_origin: 14'd10,
        phi_pitch: 8'd16,
        z_origin: 14'sd8000,
        z_pitch: 6'd63,
        bend_scale: 6'sd31
    };
    cases[2] = '{7, entry, 100, 31, -16, 100, 1'b1, 110, -6431, 0, 3};
    entry.enable = 1'b0;
    cases[3] = '{8, entry, 0, 0, 0, 200, 1'b0, 0, 0, 0, 0};
    entry.enable = 1'b1;
    entry.layer = 3'd7;
    cases[4] = '{9, entry, 0, 0, 0, 200, 1'b0, 0, 0, 0, 0};
    entry.layer = 3'd6;
    entry.bend_scale = 6'sd1;
    cases[5] = '{10, entry, 0, 0, 1, 0, 1'b0, 0, 0, 0, 0};

    foreach (cases[i]) begin
      agent.post(1'b1, cases[i].index, cases[i].entry);
      wait_for_agent();
    end

    foreach (cases[i]) begin
      lane_slot_t value;
      geom_stub_t stub;
      bit kept;
      value = '{
          slot: 1'b1,
          valid: 1'b1,
          link: LinkIdWidth'(2 * Pair + cases[i].index / 128),
          index: '0,
          word: '0
      };
      value.word.valid = 1'b1;
      value.word.module_id = 7'(cases[i].index % 128);
      value.word.strip = 10'(cases[i].strip);
      value.word.column = 5'(cases[i].column);
      value.word.bend = 5'(cases[i].bend);
      kept = model.lookup(value, cases[i].tolerance, stub);
      if (kept != cases[i].kept || (kept && (int'(stub.phi) != cases[i].phi ||
          int'(stub.z) != cases[i].z || int'(stub.col_lo) != cases[i].col_lo ||
          int'(stub.col_hi) != cases[i].col_hi))) begin
        $fatal(1, "arithmetic case %0d: model gives kept %b phi %0d z %0d columns %0d to %0d", i,
               kept, stub.phi, $signed(stub.z), stub.col_lo, stub.col_hi);
      end

      next_slot  = 1'b1;
      next_start = 1'b1;
      next_lane  = value;
      next_tol   = cases[i].tolerance;
      step();
      idle(LatGeom + 2);
    end
  endtask

  // a request raised inside the stub cycles waits for the first free cycle
  task automatic test_access_timing();
    for (int round = 0; round < 8; round++) begin
      for (int offset = 0; offset < Period; offset++) begin
        next_slot  = offset < StubCycles;
        next_start = offset == 0;
        next_lane  = random_lane(3);
        if (offset == 4 * round + 1)
          agent.post(1'b1, 128 * (round % 2) + round % 4, random_entry());
        if (offset == 4 * round + 3 && agent.idle()) agent.post(1'b0, round % 4, '0);
        step();
      end
    end
    wait_for_agent();
  endtask

  // Table accesses at the edges of the free cycles: a write served in the first free cycle
  // just after a lookup of its entry, and a write or a read served in the last free cycle,
  // whose acknowledge cycle carries a lookup of the same entry. Half of the accesses in the
  // last free cycle meet a flush.
  task automatic test_table_edges();
    for (int round = 0; round <= 8; round++) begin
      int entry = 128 * (round % 2) + round % 4;
      for (int offset = 0; offset < Period; offset++) begin
        next_slot  = offset < StubCycles && round < 8;
        next_start = offset == 0;
        next_lane  = random_lane(3);
        if (offset == 0 || offset == StubCycles - 1) begin
          next_lane.valid = 1'b1;
          next_lane.word.valid = 1'b1;
          next_lane.link = LinkIdWidth'(2 * Pair + entry / 128);
          next_lane.word.module_id = 7'(entry % 128);
        end
        if (round < 8) begin
          if (offset == StubCycles - 1) agent.post(1'b1, entry, random_entry());
          if (offset == Period - 1) begin
            if (!agent.idle()) $fatal(1, "table edge round %0d: access still pending", round);
            agent.post(1'(round % 2), entry, random_entry());
            next_flush = round >= 4;
          end
        end
        step();
      end
    end
    wait_for_agent();
  endtask

  // a reset in the middle of the stub cycles, then a table read in the first cycle out of reset
  task automatic test_reset();
    wait_for_agent();
    for (int offset = 0; offset < Period; offset++) begin
      next_slot  = offset < StubCycles;
      next_start = offset == 0;
      next_lane  = random_lane(15);
      next_reset = offset >= 12 && offset < 15;
      step();
    end
    idle(2);
    for (int offset = 0; offset < StubCycles; offset++) begin
      next_slot  = 1'b1;
      next_start = offset == 0;
      next_lane  = random_lane(15);
      next_reset = offset < 2;
      if (offset == 2) agent.post(1'b0, 128 + 3, '0);
      step();
    end
    wait_for_agent();
    next_reset = 1'b1;
    step();
    agent.post(1'b0, 5, '0);
    wait_for_agent();
  endtask

  initial begin
    model = new();
    agent = new(model);
    cycle = 0;
    stubs_checked = 0;
    drops_checked = 0;
    bend_tol = 0;
    next_slot = 1'b0;
    next_start = 1'b0;
    next_flush = 1'b0;
    next_reset = 1'b0;
    next_tol = -1;
    next_lane = '0;
    lane = '0;
    sched_geom = '0;
    sched_geom_cfg = CfgReset;
    lut_req = '0;
    flush = 1'b0;

    rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_ni = 1'b1;
    idle(3);

    // fill the part of the table the traffic uses while no event is open
    for (int index = 0; index < LutDepth; index++) begin
      if (index % 128 < 16) begin
        agent.post(1'b1, index, random_entry());
        wait_for_agent();
      end
    end

    test_arithmetic();
    test_access_timing();
    test_table_edges();
    test_reset();

    for (int period = 0; period < 200; period++) begin
      run_period(int'($urandom_range(0, 100)), 15);
      if (period % 50 == 25) begin
        idle(int'($urandom_range(1, 60)));
      end
      if (period % 50 == 40) begin
        for (int offset = 0; offset < Period; offset++) begin
          next_slot  = offset < StubCycles;
          next_start = offset == 0;
          next_lane  = random_lane(15);
          next_flush = offset == 20;
          step();
        end
        idle(40);
      end
    end
    wait_for_agent();
    idle(LatGeom + 2);

    $display("%0d stubs, %0d drops and %0d table accesses checked", stubs_checked, drops_checked,
             agent.acks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
