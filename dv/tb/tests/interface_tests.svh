// cycle arithmetic mixes int and longint on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// accesses on exact cycles and output events by period start
class bht_interface_test extends bht_physics_test;
  // the lanes carry stub cycles 0 to 31 from T0 + D + 8, and the tables are busy then
  localparam int LaneFirst = Skew + 8;
  localparam int StubCycleCount = 32;

  // period start of the first event since the last lock, 0 while the tables are free
  longint table_first;

  // access cycles seen, writes and reads
  int table_cycles_min[2] = '{1000, 1000};
  int table_cycles_max[2] = '{0, 0};

  function new(bht_env env, string name);
    super.new(env, name);
  endfunction

  function bht_out_event output_at(longint t0);
    foreach (env.monitor.events[i])
    if (env.monitor.events[i].start_cycle == t0 + env.latency - (OutFrameWords - 1))
      return env.monitor.events[i];
    return null;
  endfunction

  function bit apb_idle();
    return env.apb.requests.size() == 0 && env.apb.state == bht_apb_master::ApbIdle;
  endfunction

  function bht_apb_item item_of(bit write, bit [15:0] addr, bit [31:0] data = 0,
                                bit [3:0] strb = 4'hF);
    bht_apb_item item = new();
    item.write = write;
    item.addr  = addr;
    item.wdata = data;
    item.strb  = strb;
    item.prot  = 3'($urandom);
    return item;
  endfunction

  // setup phase in the cycle before first_access, returns once the access has completed
  task access_at(bht_apb_item item, longint first_access);
    if (env.cycle > first_access - 2)
      env.fail($sformatf("access to %h planned for cycle %0d, too late at cycle %0d", item.addr,
                         first_access, env.cycle));
    env.wait_until(first_access - 2);
    while (!apb_idle()) @(env.cycle_done);
    env.apb.post(item);
    while (!item.done) @(env.cycle_done);
    if (item.start_cycle != first_access - 1)
      env.fail($sformatf("access to %h started its setup phase at cycle %0d, planned %0d",
                         item.addr, item.start_cycle, first_access - 1));
  endtask

  // register access, complete in its first access cycle
  task register_at(bit write, bit [15:0] addr, longint first_access, inout bit [31:0] data,
                   input bit [3:0] strb = 4'hF, input bit expect_error = 0);
    bht_apb_item item = item_of(write, addr, data, strb);
    access_at(item, first_access);
    if (item.done_cycle != item.start_cycle + 1)
      env.fail($sformatf("register %s %h took %0d access cycles, expected 1",
                         write ? "write" : "read", addr, item.done_cycle - item.start_cycle));
    if (item.slverr != expect_error)
      env.fail($sformatf("register %s %h: PSLVERR %0d, expected %0d", write ? "write" : "read",
                         addr, item.slverr, expect_error));
    if (!write) data = item.rdata;
  endtask

  function bit table_busy(longint cycle);
    if (table_first == 0 || cycle < table_first + LaneFirst) return 0;
    return (cycle - table_first - LaneFirst) % PeriodCycles < StubCycleCount;
  endfunction

  // completion cycle of a table access whose first access cycle is a
  function longint table_done(longint a, bit write);
    longint free = a + 1;
    while (table_busy(free)) free++;
    return write ? free + 1 : free + 3;
  endfunction

  static function bit [15:0] table_addr(int pair, int index, bit high);
    return 16'h4000 + 16'h0800 * pair + 8 * index + (high ? 4 : 0);
  endfunction

  // table access against the schedule and the bounds
  task table_at(bht_apb_item item, longint first_access, string what);
    longint expected = table_done(first_access, item.write);
    int cycles;
    access_at(item, first_access);
    cycles = int'(item.done_cycle - item.start_cycle);
    if (cycles < table_cycles_min[item.write]) table_cycles_min[item.write] = cycles;
    if (cycles > table_cycles_max[item.write]) table_cycles_max[item.write] = cycles;
    if (item.done_cycle != expected)
      env.fail($sformatf(
               "%s: table %s %h from cycle %0d completed at cycle %0d after %0d access cycles, expected cycle %0d",
               what, item.write ? "write" : "read", item.addr, first_access, item.done_cycle,
               cycles, expected));
    if (cycles < (item.write ? 3 : 5) || cycles > (item.write ? 35 : 37))
      env.fail($sformatf("%s: table %s %h took %0d access cycles, outside %0d to %0d", what,
                         item.write ? "write" : "read", item.addr, cycles, item.write ? 3 : 5,
                         item.write ? 35 : 37));
    if (item.slverr) env.fail($sformatf("%s: table access %h set PSLVERR", what, item.addr));
  endtask

  task commit_detector();
    env.write_staging(env.detector.cfg);
    env.write(16'h0008, 32'h1);
    env.active = env.detector.cfg.copy();
  endtask
endclass

// register and table access cycles
class bht_apb_timing_test extends bht_interface_test;
  function new(bht_env env);
    super.new(env, "apb_timing");
  endfunction

  // events left whole around the resets
  // Every link is in step, so each header cluster starts at a period start. The lock point is
  // the first cluster at least D cycles after the first cycle out of reset.
  function void check_resets(longint first, int count, longint resets[$], longint releases[$]);
    int whole = 0;
    for (int i = 0; i < count; i++) begin
      longint t0 = first + PeriodCycles * i;
      longint next_reset = 64'h7FFF_FFFF_FFFF;
      bit processed = 1'b1;
      bht_out_event out = output_at(t0);
      foreach (resets[r]) begin
        longint lock = first + PeriodCycles * ((releases[r] + Skew - first + PeriodCycles - 1) / PeriodCycles);
        if (t0 >= resets[r] && t0 <= lock) processed = 1'b0;
        if (resets[r] > t0 && resets[r] < next_reset) next_reset = resets[r];
      end
      if (processed && t0 + env.latency < next_reset) begin
        whole++;
        if (out == null) env.fail($sformatf("no output for the event at %0d (index %0d)", t0, i));
      end else if ((!processed || t0 + env.latency - (OutFrameWords - 1) >= next_reset) && out != null)
        env.fail($sformatf("event %0d at %0d (index %0d) left, but a reset dropped it or it came before the next lock",
                           out.id, t0, i));
    end
    $display("apb_timing: %0d events left whole around %0d resets", whole, resets.size());
  endfunction

  task run();
    longint first, a, reset_rise, out_of_reset;
    bht_apb_item item;
    bit [31:0] data;
    bit [63:0] written[int];
    bht_event events[$];
    int steps = PeriodCycles + 1;
    int pair, index;
    longint resets[$], releases[$];

    // unlocked, every cycle is free
    table_first = 0;
    env.wait_until(12);
    register_at(0, 16'h0000, 14, data);
    if (data != 32'h4248_5401) env.fail($sformatf("ID reads %h", data));
    register_at(0, 16'h0004, 16, data);
    data = 32'h0004_095D;
    register_at(1, 16'h011C, 18, data);
    register_at(0, 16'h011C, 20, data);
    register_at(0, 16'h000C, 22, data);
    register_at(0, 16'h021C, 24, data);
    register_at(0, 16'h0854, 26, data);
    data = 32'h1;
    register_at(1, 16'h0008, 28, data);
    for (int i = 0; i < 4; i++) begin
      a = env.cycle + 6;
      pair = 2 * i + 1;
      index = 64 + 13 * i;
      data = $urandom;
      register_at(1, table_addr(pair, index, 0), a, data);
      written[256*pair+index][31:0] = data;
      item = item_of(1, table_addr(pair, index, 1), $urandom);
      written[256*pair+index][63:32] = item.wdata;
      table_at(item, a + 2 + i % 2, "unlocked");
      item = item_of(0, table_addr(pair, index, i % 2));
      table_at(item, env.cycle + 2, "unlocked");
      if (item.rdata != (i % 2 ? written[256*pair+index][63:32] : written[256*pair+index][31:0]))
        env.fail($sformatf("unlocked table read %h returned %h", item.addr, item.rdata));
    end

    // locked, a write and a read at every phase
    // The first step falls before the stub cycles of the first event.
    env.bring_up();
    first = env.lock_at(env.next_start()) + PeriodCycles;
    table_first = first;
    for (int i = 0; i < 4 * steps + 24; i++) events.push_back(env.gen.physics_event(3, 0, 0, 30));
    send_all(first, events);
    for (int step = 0; step < steps; step++) begin
      int phase = step % PeriodCycles;
      pair = step % NumPairs;
      index = 128 * (step % 2) + 64 + step;
      a = first + PeriodCycles * (4 * step) + phase;
      data = $urandom;
      register_at(1, table_addr(pair, index, 0), a - 3, data);
      written[256*pair+index][31:0] = data;
      item = item_of(1, table_addr(pair, index, 1), $urandom);
      written[256*pair+index][63:32] = item.wdata;
      table_at(item, a, $sformatf("write at phase %0d", phase));
      register_at(0, 16'h0104, item.done_cycle + 2, data);
      a += 2 * PeriodCycles;
      item = item_of(0, table_addr(pair, index, step % 2));
      table_at(item, a, $sformatf("read at phase %0d", phase));
      if (item.rdata != (step % 2 ? written[256*pair+index][63:32] : written[256*pair+index][31:0]))
        env.fail($sformatf("table read %h at phase %0d returned %h", item.addr, phase,
                           item.rdata));
    end

    // table write pending over a reset
    // It restarts in the first cycle out of reset, finds the holding register empty and fails.
    // The entry, written in the first locked step, holds its old word or, where the reset let the
    // waiting write finish, the new one.
    env.monitor.allow_cut = 1;
    begin
      longint t0 = first + PeriodCycles * (4 * steps + 2);
      bit [63:0] entry = {32'hC3C3_1234, 32'h5A5A_0F0F};
      logic [71:0] word;
      pair = 0;
      index = 64;
      a = t0 + LaneFirst + 2;
      reset_rise = a + 9;
      out_of_reset = reset_rise + 2;
      data = entry[31:0];
      register_at(1, table_addr(pair, index, 0), a - 3, data);
      env.schedule_reset(a + 3, reset_rise);
      resets.push_back(a + 3);
      releases.push_back(out_of_reset);
      item = item_of(1, table_addr(pair, index, 1), entry[63:32]);
      access_at(item, a);
      if (item.done_cycle != out_of_reset || !item.slverr)
        env.fail($sformatf(
                 "table write pending over reset completed at cycle %0d with PSLVERR %0d, expected cycle %0d (first cycle out of reset) with PSLVERR 1",
                 item.done_cycle, item.slverr, out_of_reset));
      env.table_peek(pair, index, word);
      if (word === bht_model_ecc::encode(entry)) written[256*pair+index] = entry;
      else if (word !== bht_model_ecc::encode(written[256*pair+index]))
        env.fail($sformatf("entry of the write pending over reset holds %h, neither its old nor its new word",
                           word));
      env.model.table_settle(pair, index, word);
    end
    table_first = 0;
    item = item_of(0, table_addr(pair, index, 0));
    table_at(item, env.cycle + 2, "low word after reset");
    if (item.rdata != written[256*pair+index][31:0])
      env.fail($sformatf("low word after a refused high-word write reads %h, expected %h",
                         item.rdata, written[256*pair+index][31:0]));
    commit_detector();

    // table read pending over a one-cycle reset
    begin
      longint t0 = first + PeriodCycles * (4 * steps + 14);
      pair = 3;
      index = 128 + 64 + 3;
      table_first = first;
      a = t0 + LaneFirst + 5;
      reset_rise = a + 3;
      out_of_reset = reset_rise + 2;
      env.schedule_reset(a + 2, reset_rise);
      resets.push_back(a + 2);
      releases.push_back(out_of_reset);
      item = item_of(0, table_addr(pair, index, 1));
      access_at(item, a);
      if (item.done_cycle != out_of_reset + 4)
        env.fail($sformatf(
                 "table read pending over reset completed at cycle %0d, expected %0d (first cycle out of reset %0d)",
                 item.done_cycle, out_of_reset + 4, out_of_reset));
      if (item.rdata != written[256*pair+index][63:32])
        env.fail($sformatf("table read pending over reset returned %h, expected %h", item.rdata,
                           written[256*pair+index][63:32]));
    end
    table_first = 0;
    commit_detector();
    env.drain();
    check_resets(first, events.size(), resets, releases);
    $display("apb_timing: %0d steps over every phase, table writes of %0d to %0d and reads of %0d to %0d access cycles, two resets with a table access pending",
             steps, table_cycles_min[1], table_cycles_max[1], table_cycles_min[0],
             table_cycles_max[0]);
  endtask
endclass

// error responses, strobes, address bits 1:0 and the holding register
class bht_apb_errors_test extends bht_interface_test;
  function new(bht_env env);
    super.new(env, "apb_errors");
  endfunction

  task access(bit write, bit [15:0] addr, inout bit [31:0] data, input bit [3:0] strb,
              input bit expect_error, input string what);
    bht_apb_item item = item_of(write, addr, data, strb);
    item.gap = $urandom % 2;
    env.apb_do(item);
    if (item.slverr != expect_error)
      env.fail($sformatf("%s: %s %h with PSTRB %04b, PSLVERR %0d, expected %0d", what,
                         write ? "write" : "read", addr, strb, item.slverr, expect_error));
    if (!write) begin
      if (expect_error && item.rdata != 0)
        env.fail($sformatf("%s: failed read %h returned %h, expected 0", what, addr, item.rdata));
      data = item.rdata;
    end
  endtask

  task read_expect(bit [15:0] addr, bit [31:0] expected, string what, bit [3:0] strb = 4'h0);
    bit [31:0] data;
    access(0, addr, data, strb, 0, what);
    if (data != expected) env.fail($sformatf("%s: %h reads %h, expected %h", what, addr, data,
                                             expected));
  endtask

  // both sets against their expected words
  task check_sets(bht_config staging, bht_config active, string what);
    for (int i = 0; i < 16; i++) begin
      read_expect(16'h0100 + 4 * i, staging.word(i), $sformatf("%s, staging word %0d", what, i));
      read_expect(16'h0200 + 4 * i, active.word(i), $sformatf("%s, active word %0d", what, i));
    end
  endtask

  task table_expect(int pair, int index, bit [63:0] expected, string what);
    read_expect(table_addr(pair, index, 0), expected[31:0], $sformatf("%s, low word", what),
                4'($urandom));
    read_expect(table_addr(pair, index, 1), expected[63:32], $sformatf("%s, high word", what),
                4'($urandom));
  endtask

  task run();
    bit [15:0] unmapped[] = '{
        16'h0018, 16'h00FC, 16'h0140, 16'h01FC, 16'h0240, 16'h03FC, 16'h0414, 16'h0418,
        16'h041C, 16'h0434, 16'h0634, 16'h0640, 16'h07FC, 16'h0870, 16'h0874, 16'h0FFC,
        16'h3FFC, 16'h8800, 16'h8804, 16'hC000, 16'hFFFC
    };
    bit [15:0] read_only[] = '{
        16'h0000, 16'h0004, 16'h000C, 16'h0400, 16'h0630, 16'h0800, 16'h081C, 16'h0820,
        16'h083C, 16'h0840, 16'h0844, 16'h0848, 16'h084C, 16'h0850, 16'h0854, 16'h0858
    };
    bit [3:0] partial[] = '{4'h0, 4'h1, 4'h2, 4'h4, 4'h8, 4'h3, 4'h7, 4'hE, 4'h5};
    bht_config reset_set = new();
    bht_config staged;
    bit [31:0] data, low_held;
    longint first;
    bht_event events[$];
    env.wait_until(10);

    // unmapped addresses, read and written with ones
    foreach (unmapped[i]) begin
      access(0, unmapped[i], data, 4'h0, 1, "unmapped");
      data = '1;
      access(1, unmapped[i], data, 4'hF, 1, "unmapped");
    end

    // read-only registers and the active set
    foreach (read_only[i]) begin
      data = '1;
      access(1, read_only[i], data, 4'hF, 1, "read-only");
    end
    for (int i = 0; i < 16; i++) begin
      data = '1;
      access(1, 16'h0200 + 4 * i, data, 4'hF, 1, "active set");
    end
    read_expect(16'h0000, 32'h4248_5401, "ID after writes");
    read_expect(16'h0004, {16'(env.latency), 8'(Skew), 6'd0, env.vertex_en, env.estimator_en},
                "BUILD after writes");
    read_expect(16'h0854, 0, "lock counter after a write");
    check_sets(reset_set, reset_set, "after failed writes");

    // partial strobes on staging and CTRL
    // The timer is unlocked, so a commit would apply at once.
    foreach (partial[i]) begin
      data = 32'h1234_5678;
      access(1, 16'h0104, data, partial[i], 1, "partial staging write");
    end
    read_expect(16'h0104, reset_set.word(1), "staging word 1 after partial writes");
    staged = reset_set.copy();
    staged.k = 3140;
    staged.peak_threshold = 4;
    data = staged.word(1);
    access(1, 16'h0104, data, 4'hF, 0, "staging word 1");
    foreach (partial[i]) begin
      data = 32'h1;
      access(1, 16'h0008, data, partial[i], 1, "partial commit");
    end
    check_sets(staged, reset_set, "after partial commits");

    // reads with any strobes, and address bits 1:0
    read_expect(16'h0001, 32'h4248_5401, "ID at byte 1", 4'h0);
    read_expect(16'h0002, 32'h4248_5401, "ID at byte 2", 4'h5);
    read_expect(16'h0003, 32'h4248_5401, "ID at byte 3", 4'hF);
    staged.bend_tol = 40;
    data = staged.word(1);
    access(1, 16'h0107, data, 4'hF, 0, "staging word 1 at byte 3");
    read_expect(16'h0106, staged.word(1), "staging word 1 at byte 2");
    data = 32'h1;
    access(1, 16'h000A, data, 4'hF, 0, "commit at byte 2");
    check_sets(staged, staged, "after a commit at byte 2");
    access(0, 16'h001B, data, 4'h0, 1, "unmapped at byte 3");

    // one holding register for all pairs, kept over high-word writes and failed accesses
    low_held = 32'hA5A5_0001;
    data = low_held;
    access(1, table_addr(0, 100, 0) + 1, data, 4'hF, 0, "low word at byte 1");
    data = 32'h8100_0001;
    access(1, table_addr(8, 201, 1) + 2, data, 4'hF, 0, "high word at byte 2");
    table_expect(8, 201, {32'h8100_0001, low_held}, "entry of another pair than the low word");
    data = 32'h8100_0002;
    access(1, table_addr(3, 150, 1), data, 4'hF, 0, "second high word");
    table_expect(3, 150, {32'h8100_0002, low_held}, "second entry from one low word");
    data = 32'h0BAD_0BAD;
    access(1, table_addr(5, 77, 0), data, 4'h3, 1, "partial low word");
    data = 32'h0BAD_0BAD;
    access(1, 16'h8800, data, 4'hF, 1, "low word of pair 9");
    data = 32'h8100_0003;
    access(1, table_addr(5, 77, 1), data, 4'hF, 0, "high word after failed low words");
    table_expect(5, 77, {32'h8100_0003, low_held}, "entry after failed low words");
    data = 32'h0BAD_0BAD;
    access(1, table_addr(5, 77, 1), data, 4'h7, 1, "partial high word");
    data = 32'h0BAD_0BAD;
    access(1, table_addr(5, 77, 1), data, 4'h0, 1, "high word without strobes");
    table_expect(5, 77, {32'h8100_0003, low_held}, "entry after failed high words");

    // reset empties the holding register, returns the registers to their reset values and keeps
    // the tables
    env.reset(4);
    data = 32'h8100_0004;
    access(1, table_addr(5, 77, 1), data, 4'hF, 1, "high word after reset");
    data = 32'h0BAD_0BAD;
    access(1, table_addr(5, 77, 0), data, 4'h7, 1, "partial low word after reset");
    data = 32'h8100_0004;
    access(1, table_addr(5, 77, 1), data, 4'hF, 1, "high word after a partial low word");
    table_expect(5, 77, {32'h8100_0003, low_held}, "entry after refused high words");
    table_expect(8, 201, {32'h8100_0001, low_held}, "entry kept over reset");
    low_held = 32'hA5A5_0002;
    data = low_held;
    access(1, table_addr(6, 90, 0), data, 4'hF, 0, "low word after reset");
    data = 32'h8100_0004;
    access(1, table_addr(6, 90, 1), data, 4'hF, 0, "high word after a low word");
    table_expect(6, 90, {32'h8100_0004, low_held}, "entry written after reset");
    check_sets(reset_set, reset_set, "after reset");

    // partial clear, re-lock and commit while locked
    start(first);
    for (int i = 0; i < 24; i++) events.push_back(env.gen.physics_event(3, 0, 0, 30));
    send_all(first, events);
    env.wait_until(first + 3 * PeriodCycles);
    read_expect(16'h0854, 1, "lock counter");
    foreach (partial[i]) begin
      data = 32'h4;
      access(1, 16'h0008, data, partial[i], 1, "partial counter clear");
      data = 32'h2;
      access(1, 16'h0008, data, partial[i], 1, "partial re-lock");
    end
    staged = env.detector.cfg.copy();
    staged.peak_threshold = 7;
    data = staged.word(1);
    access(1, 16'h0104, data, 4'hF, 0, "staging word 1 while locked");
    data = 32'h1;
    access(1, 16'h0008, data, 4'h7, 1, "partial commit while locked");
    access(0, 16'h000C, data, 4'h0, 0, "STATUS after a partial commit");
    if (data[15:0] != 16'h0001)
      env.fail($sformatf("STATUS reads %h after a partial commit while locked, expected LOCKED only",
                         data));
    env.wait_until(env.cycle + 4 * PeriodCycles);
    read_expect(16'h0854, 1, "lock counter after partial clears and re-locks");
    read_expect(16'h0204, env.detector.cfg.word(1), "active word 1 after a partial commit");
    data = 32'h4;
    access(1, 16'h0008, data, 4'hF, 0, "counter clear");
    read_expect(16'h0854, 0, "lock counter after a clear");
    env.drain();
    check_clean(events);
    $display("apb_errors: %0d unmapped addresses, %0d read-only registers, %0d strobe patterns",
             unmapped.size(), read_only.size() + 16, partial.size());
  endtask
endclass

// commits and staging writes around a period start
// The second set disables every link, so its events must leave without tracks.
class bht_commit_edges_test extends bht_interface_test;
  bit [17:0] enable_of[int];

  function new(bht_env env);
    super.new(env, "commit_edges");
  endfunction

  task stage_at(bit [17:0] enable, longint done);
    bit [31:0] data = 32'(enable);
    register_at(1, 16'h0100, done, data);
  endtask

  task commit_at(longint done);
    bit [31:0] data = 32'h1;
    register_at(1, 16'h0008, done, data);
  endtask

  // STATUS reads back to back after a commit
  // COMMIT_PENDING may read either value in the cycle of the period start.
  task status_around(longint done, longint t0, bit locked, int count);
    bht_apb_item items[$];
    for (int i = 0; i < count; i++) begin
      items.push_back(item_of(0, 16'h000C, 0, 4'h0));
      env.apb.post(items[$]);
    end
    while (!items[$].done) @(env.cycle_done);
    foreach (items[i]) begin
      bht_apb_item item = items[i];
      bit pending_expected = item.done_cycle < t0;
      if (item.rdata[0] != locked || item.rdata[15:2] != 0 ||
          (item.done_cycle != t0 && item.rdata[1] != pending_expected))
        env.fail($sformatf(
                 "STATUS read at cycle %0d (period start %0d, commit at %0d) reads %h, expected LOCKED %0d and COMMIT_PENDING %0d",
                 item.done_cycle, t0, done, item.rdata, locked, pending_expected));
    end
  endtask

  task run();
    longint first;
    bht_event events[$];
    bit [17:0] all = '1;
    bit [17:0] none = '0;
    bit [17:0] without_last = 18'h1FFFF;
    bit [31:0] data;
    longint t[int];
    int event_count = 46;
    env.monitor.allow_cut = 1;
    start(first);
    for (int i = 0; i < event_count; i++) begin
      events.push_back(env.gen.physics_event(6, 0, 0, 10));
      t[i] = first + PeriodCycles * i;
      enable_of[i] = all;
    end
    send_all(first, events);

    // commit one cycle before a period start
    stage_at(none, t[1] + 10);
    commit_at(t[2] - 1);
    enable_of[2] = none;
    stage_at(all, t[2] + 5);
    commit_at(t[3] - 1);

    // commit in the cycle of a period start applies from the next period
    stage_at(none, t[4] + 10);
    commit_at(t[5]);
    enable_of[6] = none;
    stage_at(all, t[6] + 5);
    commit_at(t[7] - 1);

    // commit one cycle after a period start
    stage_at(none, t[8] + 10);
    commit_at(t[9] + 1);
    enable_of[10] = none;
    stage_at(all, t[10] + 5);
    commit_at(t[11] - 1);

    // staging write one cycle before the period start that takes a pending commit
    commit_at(t[12] + 10);
    stage_at(none, t[13] - 1);
    enable_of[13] = none;
    stage_at(all, t[13] + 5);
    commit_at(t[14] - 1);

    // staging write in the cycle of that period start waits for the next commit
    commit_at(t[15] + 10);
    stage_at(none, t[16]);
    register_at(0, 16'h0100, t[17] + 5, data);
    if (data != 32'(none)) env.fail($sformatf("staging word 0 reads %h, expected 0", data));
    register_at(0, 16'h0200, t[17] + 7, data);
    if (data != 32'(all))
      env.fail($sformatf(
               "active word 0 reads %h after a staging write at a period start with no later commit, expected %h",
               data, 32'(all)));
    stage_at(all, t[18] + 5);

    // commits in consecutive periods
    for (int i = 20; i < 24; i++) begin
      enable_of[i] = i % 2 ? all : none;
      stage_at(enable_of[i], t[i] - 6);
      commit_at(t[i] - 1);
    end

    // COMMIT_PENDING up to the period start, free in it, clear after it
    commit_at(t[25] - 10);
    status_around(t[25] - 10, t[25], 1, 7);
    commit_at(t[26] - 9);
    status_around(t[26] - 9, t[26], 1, 7);

    // commit pending over a re-lock
    // It applies at the first period start after the next lock, and the traffic locks at t[37].
    stage_at(without_last, t[36] + 2);
    commit_at(t[36] + 5);
    data = 32'h2;
    register_at(1, 16'h0008, t[36] + 8, data);
    register_at(0, 16'h000C, t[36] + 20, data);
    if (data[1:0] != 2'b10)
      env.fail($sformatf("STATUS reads %h after a re-lock with a commit pending, expected COMMIT_PENDING only",
                         data));
    register_at(0, 16'h0200, t[36] + 22, data);
    if (data != 32'(all))
      env.fail($sformatf("active word 0 reads %h while unlocked with a commit pending", data));
    register_at(0, 16'h000C, t[37] + 20, data);
    if (data[1:0] != 2'b11)
      env.fail($sformatf("STATUS reads %h after the next lock, expected LOCKED and COMMIT_PENDING",
                         data));
    register_at(0, 16'h0200, t[38] + 5, data);
    if (data != 32'(without_last))
      env.fail($sformatf("active word 0 reads %h after the first period start of the new lock, expected %h",
                         data, 32'(without_last)));
    register_at(0, 16'h000C, t[38] + 7, data);
    if (data[1:0] != 2'b01)
      env.fail($sformatf("STATUS reads %h after the pending commit applied, expected LOCKED only",
                         data));
    for (int i = 38; i < event_count; i++) enable_of[i] = without_last;
    env.drain();

    foreach (enable_of[i]) begin
      bht_out_event out;
      if (i >= 28 && i < 38) continue;
      out = output_at(t[i]);
      if (out == null) env.fail($sformatf("no output for event %0d (index %0d)", events[i].id, i));
      else if (out.link_error != 0 || out.resync)
        env.fail($sformatf("event %0d (index %0d): link errors %05h resync %0d", out.id, i,
                           out.link_error, out.resync));
      else if (enable_of[i] == none && out.tracks.size() != 0)
        env.fail($sformatf(
                 "event %0d (index %0d) has %0d tracks, but was due to run with every link disabled",
                 out.id, i, out.tracks.size()));
      else if (enable_of[i] != none && out.tracks.size() == 0)
        env.fail($sformatf(
                 "event %0d (index %0d) has no track, but was due to run with the links enabled",
                 out.id, i));
    end
    $display("commit_edges: commits at T0 - 1, T0 and T0 + 1, staging writes at T0 - 1 and T0, a commit over a re-lock");
  endtask
endclass

// a commit written while unlocked, with an earlier commit pending from before the re-lock
// Links 5, 9 and 14 send nothing, so the link error bits of each output header show which set
// its event ran with: all links enabled gives 5, 9 and 14, and each set below masks its own.
class bht_commit_relock_test extends bht_interface_test;
  localparam bit [17:0] Absent = 18'h04220;
  localparam bit [17:0] EnableA = 18'h3FFDF;
  localparam bit [17:0] EnableB = 18'h3FDFF;
  localparam bit [17:0] EnableC = 18'h3BFFF;
  localparam bit [17:0] EnableD = 18'h3FDDF;

  function new(bht_env env);
    super.new(env, "commit_relock");
  endfunction

  task stage_at(bit [17:0] enable, longint done);
    bit [31:0] data = 32'(enable);
    register_at(1, 16'h0100, done, data);
  endtask

  task control_at(bit [31:0] action, longint done);
    bit [31:0] data = action;
    register_at(1, 16'h0008, done, data);
  endtask

  task status_at(longint done, bit [1:0] expected, string what);
    bit [31:0] data;
    register_at(0, 16'h000C, done, data);
    if (data[1:0] != expected)
      env.fail($sformatf("%s: STATUS reads %h, expected COMMIT_PENDING %0d and LOCKED %0d", what,
                         data, expected[1], expected[0]));
  endtask

  task active_at(longint done, bit [17:0] expected, string what);
    bit [31:0] data;
    register_at(0, 16'h0200, done, data);
    if (data != 32'(expected))
      env.fail($sformatf("%s: active word 0 reads %h, expected %h", what, data, 32'(expected)));
  endtask

  function void traffic(longint t0, int count, bit expect_output);
    bht_fault faults[$];
    for (int l = 0; l < NumLinks; l++) begin
      bht_fault missing;
      if (!Absent[l]) continue;
      missing = new(FaultMissing, l);
      faults.push_back(missing);
    end
    for (int i = 0; i < count; i++)
      env.send_faults(t0 + PeriodCycles * i, env.gen.physics_event(6, 0, 0, 10), faults,
                      expect_output);
  endfunction

  function void check_headers(longint t0, int count, bit [17:0] enable, string what);
    for (int i = 0; i < count; i++) begin
      bht_out_event out = output_at(t0 + PeriodCycles * i);
      if (out == null) env.fail($sformatf("%s: no output for event index %0d", what, i));
      else if (out.link_error != (Absent & enable))
        env.fail($sformatf("%s: event index %0d has link errors %05h, expected %05h", what, i,
                           out.link_error, Absent & enable));
    end
  endfunction

  task run();
    longint first;
    longint lock;
    longint base;
    bit [17:0] all = '1;
    env.monitor.allow_cut = 1'b1;
    start(first);

    // A committed while locked, then a re-lock in the same period, before the next period start
    traffic(first, 2, 0);
    stage_at(EnableA, first + PeriodCycles + 4);
    control_at(32'h1, first + PeriodCycles + 10);
    control_at(32'h2, first + PeriodCycles + 13);
    base = first + PeriodCycles + 13;
    status_at(base + 6, 2'b10, "unlocked with A pending");
    active_at(base + 8, all, "unlocked with A pending");

    // B committed while unlocked is copied at once, and A stays pending
    stage_at(EnableB, base + 12);
    control_at(32'h1, base + 16);
    active_at(base + 18, EnableB, "second cycle after the commit of B while unlocked");
    status_at(base + 20, 2'b10, "after the commit of B while unlocked");

    // C staged while unlocked is what the pending commit takes at the first period start
    stage_at(EnableC, base + 24);
    lock = base + 60;
    void'(env.lock_at(lock));
    status_at(lock + 2 * Skew + 4, 2'b11, "locked before the first period start");
    active_at(lock + 2 * Skew + 6, EnableB, "locked before the first period start");
    traffic(lock + PeriodCycles, 8, 1);
    active_at(lock + PeriodCycles + 4, EnableC, "after the first period start");
    status_at(lock + PeriodCycles + 6, 2'b01, "after the first period start");
    env.drain();
    check_headers(lock + PeriodCycles, 8, EnableC, "pending commit after the lock");

    // with no commit pending, D committed while unlocked holds over the next lock
    base = env.cycle + 10;
    control_at(32'h2, base);
    status_at(base + 4, 2'b00, "unlocked, nothing pending");
    stage_at(EnableD, base + 8);
    control_at(32'h1, base + 12);
    active_at(base + 14, EnableD, "second cycle after the commit of D while unlocked");
    status_at(base + 16, 2'b00, "after the commit of D while unlocked");
    lock = base + 50;
    void'(env.lock_at(lock));
    traffic(lock + PeriodCycles, 6, 1);
    status_at(lock + PeriodCycles + 6, 2'b01, "after the first period start with D");
    active_at(lock + PeriodCycles + 8, EnableD, "after the first period start with D");
    env.drain();
    check_headers(lock + PeriodCycles, 6, EnableD, "commit while unlocked, nothing pending");
    $display("commit_relock: a commit pending over a re-lock takes the staging set at the first period start after the lock, past a commit while unlocked");
  endtask
endclass

// event ID decisions, receive rules and status precedence
class bht_event_id_test extends bht_interface_test;
  typedef word_t words_t[$];
  typedef bit ctrls_t[$];

  bit [15:0] ids[NumLinks];
  int fields[NumLinks];
  bit bad_crc[NumLinks];

  function new(bht_env env);
    super.new(env, "event_id");
  endfunction

  // frame with the header fields and trailer crc of the arrays above
  function void frame_words(int link, bht_event ev, ref words_t words, ref ctrls_t ctrl);
    bit [31:0] crc = 32'hFFFF_FFFF;
    words.delete();
    ctrl.delete();
    words.push_back(env.phy.header_word(fields[link], ids[link]));
    ctrl.push_back(1'b1);
    for (int k = 1; k <= StubsPerFrame; k++) begin
      words.push_back(ev.slot_word(link, k - 1));
      ctrl.push_back(1'b0);
    end
    foreach (words[k]) crc = tb_crc_word(crc, words[k]);
    words.push_back(env.phy.trailer_word(bad_crc[link] ? ~crc : crc));
    ctrl.push_back(1'b1);
  endfunction

  function void put_words(int link, longint t0, words_t words, ctrls_t ctrl);
    longint start = t0 + env.phy.skew[link];
    env.phy.cut(link, start);
    foreach (words[k]) env.phy.put(link, start + 2 * k, ctrl[k], words[k]);
  endfunction

  function void defaults(bht_event ev);
    foreach (ids[l]) begin
      ids[l] = ev.id;
      fields[l] = l;
      bad_crc[l] = 1'b0;
    end
  endfunction

  function void send_links(longint t0, bht_event ev, bit [15:0] expected_id);
    words_t words;
    ctrls_t ctrl;
    for (int l = 0; l < NumLinks; l++) begin
      frame_words(l, ev, words, ctrl);
      put_words(l, t0, words, ctrl);
    end
    env.t0_of_id[int'(expected_id)] = t0;
  endfunction

  function bit [63:0] control_word(bit [3:0] kind);
    return {kind, 60'($urandom) << 16};
  endfunction

  task expect_event(longint t0, bit [15:0] id, bit resync, bit [17:0] link_error, string what);
    bht_out_event out = output_at(t0);
    if (out == null) env.fail($sformatf("%s: no output for the period start at %0d", what, t0));
    else if (out.id != id || out.resync != resync || out.link_error != link_error)
      env.fail($sformatf(
               "%s: event ID %0d, resync %0d, link errors %05h; expected ID %0d, resync %0d, link errors %05h",
               what, out.id, out.resync, out.link_error, id, resync, link_error));
  endtask

  task run();
    longint first, lock;
    bht_event events[$];
    longint t[int];
    bit [15:0] expected_id[int];
    bit [15:0] jump;
    int misaligned[NumLinks];
    bht_config c;
    words_t words;
    ctrls_t ctrl;
    env.phy.skew[11] = Skew;
    start(first);
    for (int i = 0; i < 40; i++) t[i] = first + PeriodCycles * i;
    foreach (misaligned[l]) misaligned[l] = 0;

    // clean, then a 9 to 9 split that is no majority
    for (int i = 0; i < 9; i++) begin
      events.push_back(env.gen.physics_event(3, 0, 0, 20));
      expected_id[i] = events[i].id;
    end
    env.send(t[0], events[0]);
    defaults(events[1]);
    for (int l = 0; l < 9; l++) begin
      ids[l] = events[1].id + 5;
      misaligned[l]++;
    end
    send_links(t[1], events[1], events[1].id);
    env.send(t[2], events[2]);

    // 9 to 8 once the header with a wrong link ID is left out of the vote
    defaults(events[3]);
    jump = events[3].id + 100;
    for (int l = 0; l < 9; l++) ids[l] = jump;
    fields[17] = 16;
    for (int l = 9; l < NumLinks; l++) misaligned[l]++;
    send_links(t[3], events[3], jump);
    expected_id[3] = jump;
    for (int i = 4; i < 9; i++) events[i].id = jump + 16'(i - 3);
    foreach (events[i]) if (i >= 4) expected_id[i] = events[i].id;
    env.send(t[4], events[4]);

    // 5 to 4 among the enabled links, the disabled links carrying the expected ID
    defaults(events[5]);
    jump = events[5].id + 50;
    for (int l = 9; l < 14; l++) ids[l] = jump;
    for (int l = 14; l < NumLinks; l++) misaligned[l]++;
    send_links(t[5], events[5], jump);
    expected_id[5] = jump;
    for (int i = 6; i < 9; i++) events[i].id = jump + 16'(i - 5);
    foreach (events[i]) if (i >= 6) expected_id[i] = events[i].id;
    env.gen.next_id = events[8].id + 1;
    env.send(t[6], events[6]);

    // receive rules and status precedence, link 11 late by the skew budget
    defaults(events[7]);
    ids[3] = events[7].id + 1;
    bad_crc[3] = 1'b1;
    misaligned[3]++;
    bad_crc[5] = 1'b1;
    bad_crc[13] = 1'b1;
    for (int l = 0; l < NumLinks; l++) begin
      frame_words(l, events[7], words, ctrl);
      case (l)
        // control word of another kind in slot 3, then a trailer with a wrong crc
        5: words[3] = control_word(4'h5);
        // a control word of another kind where the header belongs
        7: words[0][63:60] = 4'h5;
        // framing fault in slot 1 and a second header in the window
        // The second header must not start a frame. Behind it the words make a complete frame,
        // whose trailer falls into the next window.
        9: begin
          words.push_front(control_word(4'h5));
          words.push_front(words[1]);
          ctrl.push_front(1'b1);
          ctrl.push_front(1'b1);
          words[FrameWords+1] = env.phy.trailer_word(frame_crc(words, 2));
        end
        // a header in the trailer slot, inside the next window
        11: words[FrameWords-1] = env.phy.header_word(11, events[8].id);
        default: ;
      endcase
      if (l == 5) ctrl[3] = 1'b1;
      if (l == 15) begin
        // a valid word in the cycle after slot 5
        // It is ignored, and so is slot 6 in the cycle after it, so the trailer lands in slot 16.
        longint start = t[7] + env.phy.skew[l];
        env.phy.cut(l, start);
        foreach (words[k]) begin
          env.phy.put(l, start + 2 * k, ctrl[k], words[k]);
          if (k == 5) env.phy.put(l, start + 2 * k + 1, 1'b0, {1'b1, 63'({$urandom, $urandom})});
        end
      end else put_words(l, t[7], words, ctrl);
    end
    env.t0_of_id[int'(events[7].id)] = t[7];

    // link 9 stays silent in the next event, so the tail of its second frame meets no header
    defaults(events[8]);
    for (int l = 0; l < NumLinks; l++) begin
      if (l == 9) continue;
      frame_words(l, events[8], words, ctrl);
      put_words(l, t[8], words, ctrl);
    end
    env.t0_of_id[int'(events[8].id)] = t[8];
    fillers(t[9], 24);

    // links 0 to 8 masked for exactly the event at t[5]
    c = env.active.copy();
    c.link_enable = 18'h3FE00;
    stage_commit(c, t[4] + 4);
    c.link_enable = '1;
    stage_commit(c, t[5] + 4);

    env.wait_until(t[8] + env.latency + 40);
    expect_event(t[0], expected_id[0], 0, '0, "clean event");
    expect_event(t[1], expected_id[1], 0, 18'h001FF, "9 to 9 split");
    expect_event(t[2], expected_id[2], 0, '0, "clean event after the split");
    expect_event(t[3], expected_id[3], 1, 18'h3FE00, "9 to 8 split and a wrong link ID");
    expect_event(t[4], expected_id[4], 0, '0, "clean event after the jump");
    expect_event(t[5], expected_id[5], 1, 18'h3C000, "5 to 4 split with links 0 to 8 disabled");
    expect_event(t[6], expected_id[6], 0, '0, "clean event after the masked links");
    expect_event(t[7], expected_id[7], 0, 18'h0AAA8, "receive rules and precedence");
    expect_event(t[8], expected_id[8], 0, 18'h00200, "event after the receive rules");

    // counters while clean events keep every link busy
    for (int l = 0; l < NumLinks; l++) begin
      int expected[5] = '{0, misaligned[l], 0, 0, 0};
      if (l == 7 || l == 9) expected[0] = 1;
      if (l == 5 || l == 9 || l == 11 || l == 15) expected[3] = 1;
      if (l == 13) expected[4] = 1;
      for (int k = 0; k < 5; k++)
        env.read_check(16'(16'h0400 + 32 * l + 4 * k), 32'(expected[k]), $sformatf(
                       "link %0d error counter %0d", l, k));
    end
    env.read_check(16'h0850, 2, "resynchronization counter");
    env.drain();

    // first period after a lock, no majority
    first_after_lock(1);

    // first period after a lock, no header
    first_after_lock(0);
    $display("event_id: majority edges, voting headers, receive rules and first periods after a lock");
  endtask

  // crc of the 17 words from offset
  static function bit [31:0] frame_crc(words_t words, int offset);
    bit [31:0] crc = 32'hFFFF_FFFF;
    for (int k = 0; k <= StubsPerFrame; k++) crc = tb_crc_word(crc, words[offset+k]);
    return crc;
  endfunction

  task stage_commit(bht_config c, longint done);
    bit [31:0] data = c.word(0);
    register_at(1, 16'h0100, done - 3, data);
    data = 32'h1;
    register_at(1, 16'h0008, done, data);
    env.active = c.copy();
  endtask

  task first_after_lock(bit with_headers);
    longint lock, t0;
    bht_event ev, next;
    env.monitor.allow_cut = 1;

    // the periods that run on empty after the last event reuse early IDs
    env.t0_of_id.delete();
    env.write(16'h0008, 32'h2);
    env.wait_cycles(PeriodCycles);
    lock = env.lock_at(env.next_start());
    t0 = lock + PeriodCycles;
    ev = env.gen.physics_event(3, 0, 0, 20);
    next = env.gen.physics_event(3, 0, 0, 20);
    if (with_headers) begin
      defaults(ev);
      fields[0] = 5;
      ids[0] = 7000;
      for (int l = 1; l < 6; l++) ids[l] = 1000;
      for (int l = 6; l < 12; l++) ids[l] = 2000;
      for (int l = 12; l < NumLinks; l++) ids[l] = 3000;
      send_links(t0, ev, 1000);
      next.id = 1001;
    end else begin
      env.t0_of_id[0] = t0;
      next.id = 1;
    end
    env.send(t0 + PeriodCycles, next);
    env.drain();
    if (with_headers) begin
      expect_event(t0, 1000, 0, 18'h3FFC1, "first period after a lock, no majority");
      expect_event(t0 + PeriodCycles, 1001, 0, '0, "second period after a lock");
    end else begin
      expect_event(t0, 0, 0, '1, "first period after a lock, no header");
      expect_event(t0 + PeriodCycles, 1, 0, '0, "second period after a lock, no header before");
    end
  endtask
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on DECLFILENAME
// verilator lint_on UNUSEDSIGNAL
