// cycle arithmetic mixes int and longint on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// upsets of the geometry tables, injected into the RAM model and told to the model
// The model applies a flip after the table access of the cycle it is made in. Every flip below
// is made where no read or write of its entry lies within three cycles, so that the RAM model's
// edge and the model's cycle cannot disagree.
virtual class bht_table_test extends bht_interface_test;
  localparam int FirstLookup = Skew + 8;
  localparam int LookupCycles = 2 * StubsPerFrame;

  function new(bht_env env, string name);
    super.new(env, name);
  endfunction

  function longint period_start(longint first, int i);
    return first + PeriodCycles * i;
  endfunction

  // table cycle of stub cycle u of the event at t0
  function longint lookup_cycle(longint t0, int u);
    return t0 + FirstLookup + u;
  endfunction

  // a cycle between two events' lookups, three after the last of the event before t0
  function longint flip_cycle(longint t0);
    return t0 + FirstLookup - 2;
  endfunction

  function bit table_busy_at(longint first, longint cycle);
    if (cycle < first + FirstLookup) return 0;
    return (cycle - first - FirstLookup) % PeriodCycles < LookupCycles;
  endfunction

  // bits of the stored word, the first check_bits of them among the check bits
  // The bit index is drawn into a variable first, because Verilator 5.052 draws a $urandom index
  // of a wide vector's bit select more than once and sets other bits.
  function bit [71:0] random_mask(int bits, int check_bits = 0);
    bit [71:0] mask;
    int placed;
    int position;
    mask   = '0;
    placed = 0;
    while (placed < bits) begin
      position = placed < check_bits ? 64 + int'($urandom % 8) : int'($urandom % 64);
      if (!mask[position]) begin
        mask[position] = 1'b1;
        placed++;
      end
    end
    return mask;
  endfunction

  // clean, neither read nor written in the last three cycles, with no write-back, held access
  // or scrub read on its way
  function bit can_flip(int pair, int index);
    bht_model_table t = env.model.table_state;
    int distance;
    if (t.outcome_of(pair, index) != BhtModelEccClean) return 0;
    if (env.cycle - t.last_access[pair][index] < 3) return 0;
    if (t.wb_valid[pair] && t.wb_index[pair] == index) return 0;
    if (t.apb_active && t.apb_pair == pair && t.apb_index == index) return 0;
    if (env.model.scrub_reg || env.model.scrub_effective) begin
      distance = (index - t.scrub_pointer[pair] + 256) % 256;
      if (distance < 4 || distance > 250) return 0;
    end
    return 1;
  endfunction

  task flip_checked(int pair, int index, bit [71:0] mask);
    if (!can_flip(pair, index))
      env.fail(
          $sformatf(
          "pair %0d entry %0d is not clean or was accessed near cycle %0d", pair, index, env.cycle
          ));
    env.table_flip(pair, index, mask);
  endtask

  function int entry_index(int link, int module_id);
    return 128 * (link % 2) + module_id;
  endfunction

  // stub of one module in one slot, the only stub of that module on its link in the event
  function void place(bht_event ev, int link, int slot, bht_module m);
    bht_stub stub = new();
    stub.link = link;
    stub.module_id = m.local_id;
    stub.layer = m.layer;
    stub.strip = $urandom % m.strips;
    stub.column = $urandom % 32;
    stub.bend = urange(-2, 2);
    for (int k = 0; k < StubsPerFrame; k++)
    if (ev.slots[link][k] != null && ev.slots[link][k].module_id == m.local_id)
      ev.slots[link][k] = null;
    ev.slots[link][slot] = stub;
  endfunction

  function bht_module module_on(int link);
    return env.detector.by_link[link][$urandom%env.detector.by_link[link].size()];
  endfunction

  // entries that no module uses
  function int unused_index(int pair);
    for (int n = 0; n < 1000; n++) begin
      int index = $urandom % 256;
      if (env.detector.by_entry[pair][index] == null) return index;
    end
    return 255;
  endfunction

  // the RAM model's word against the model's, away from any write of the entry
  task expect_stored(int pair, int index, string what);
    logic [71:0] word;
    env.table_peek(pair, index, word);
    if (word !== env.model.table_state.stored[pair][index])
      env.fail($sformatf(
               "%s: pair %0d entry %0d stores %h, model %h",
               what,
               pair,
               index,
               word,
               env.model.table_state.stored[pair][index]
               ));
  endtask

  // a register read repeated until the model knows its value, which the environment compares
  task read_exact(bit [15:0] addr, output bit [31:0] data, input string what);
    for (int n = 0; n < 40; n++) begin
      bht_apb_item item = item_of(0, addr);
      env.apb_do(item);
      data = item.rdata;
      if (item.exact) return;
      env.wait_cycles(3);
    end
    env.fail($sformatf("%s (%h): the model has no exact value after 40 reads", what, addr));
  endtask

  task expect_register(bit [15:0] addr, int expected, string what);
    bit [31:0] data;
    read_exact(addr, data, what);
    if (expected >= 0 && data != expected)
      env.fail($sformatf("%s (%h) reads %0d, expected %0d", what, addr, data, expected));
  endtask

  // the table counters, TABLE_ERROR and the corrected upsets; -1 leaves a value to the model
  task check_table_registers(string what, int corrections = -1, int finds = -1, int drops = -1,
                             int sweeps = -1, int table_error = -1);
    expect_register(AddrCorrectionCount, corrections, {what, ", table corrections"});
    expect_register(AddrUncorrectableCount, finds, {what, ", uncorrectable finds"});
    expect_register(AddrTableDropCount, drops, {what, ", table drops"});
    expect_register(AddrSweepCount, sweeps, {what, ", scrub sweeps"});
    expect_register(AddrUpsetCount, 0, {what, ", corrected upsets"});
    expect_register(AddrTableError, table_error, {what, ", TABLE_ERROR"});
  endtask

  // trailer flags of the events against the model's drops
  function int check_flags(bht_event events[$]);
    int flagged = 0;
    foreach (events[i]) begin
      bht_out_event   out = output_of(events[i].id);
      bht_model_event model_event = env.model.event_of(events[i].id);
      if (out == null || model_event == null) continue;
      if (out.table_error != (model_event.table_drops > 0))
        env.fail($sformatf(
                 "event %0d: trailer table error %0d with %0d stubs dropped",
                 out.id,
                 out.table_error,
                 model_event.table_drops
                 ));
      if (out.table_error) flagged++;
    end
    return flagged;
  endfunction

  // a whole table access from first access cycle a, with its completion worked out here
  task timed_access(bht_apb_item item, longint a, longint first, bit locked, bit expect_error,
                    string what);
    longint f = a + 1;
    longint expected;
    if (locked) while (table_busy_at(first, f)) f++;
    expected = f + (item.write ? 1 : 3);
    access_at(item, a);
    if (item.done_cycle != expected)
      env.fail($sformatf(
               "%s: table %s %h from cycle %0d completed at %0d, expected %0d",
               what,
               item.write ? "write" : "read",
               item.addr,
               a,
               item.done_cycle,
               expected
               ));
    if (item.slverr != expect_error)
      env.fail($sformatf(
               "%s: table %s %h PSLVERR %0d, expected %0d",
               what,
               item.write ? "write" : "read",
               item.addr,
               item.slverr,
               expect_error
               ));
    if (expect_error && !item.write && item.rdata != 0)
      env.fail($sformatf("%s: failed table read %h returned %h", what, item.addr, item.rdata));
  endtask

  task start_table_test(output longint first, input bit all_entries);
    env.model.keep_history = 1;
    env.wait_until(env.reset_to[0] + 3);
    if (all_entries) env.program_all_tables();
    else env.program_table();
    env.commit(env.detector.cfg);
    first = env.lock_at(env.next_start()) + PeriodCycles;
  endtask
endclass

// single-bit upsets of used entries under full traffic
class bht_table_upset_single_test extends bht_table_test;
  function new(bht_env env);
    super.new(env, "table_upset_single");
  endfunction

  task run();
    longint first;
    bht_event events[$];
    int flips = 0;
    int check_flips = 0;
    int count = 30;
    start_table_test(first, 0);
    for (int i = 0; i < count; i++) events.push_back(env.gen.full_event(urange(2, 8)));
    send_all(first, events);

    // before each event, one to three entries that its stubs look up
    for (int j = 0; j < count; j++) begin
      env.wait_until(flip_cycle(period_start(first, j)));
      for (int n = urange(1, 3); n > 0; n--) begin
        int link = $urandom % NumLinks;
        int slot = $urandom % StubsPerFrame;
        bht_stub stub = events[j].slots[link][slot];
        int index;
        bit in_check;
        if (stub == null) continue;
        index = entry_index(link, stub.module_id);
        if (!can_flip(link / 2, index)) continue;
        in_check = $urandom % 4 == 0;
        env.table_flip(link / 2, index, random_mask(1, in_check));
        flips++;
        check_flips += in_check;
      end
    end
    env.drain();

    check_clean(events);
    if (check_flags(events) != 0) env.fail("a single-bit upset set a trailer table error");
    check_table_registers("after single-bit upsets", -1, 0, 0, 0, 0);
    $display(
        "table_upset_single: %0d single-bit upsets, %0d of them in check bits, %0d written back",
        flips, check_flips, env.model.count_low[bht_model::CountCorrections]);
    if (env.model.count_low[bht_model::CountCorrections] == 0)
      env.fail("no upset was written back");
  endtask
endclass

// double-bit upsets of used entries, then software rewrites them
class bht_table_upset_double_test extends bht_table_test;
  function new(bht_env env);
    super.new(env, "table_upset_double");
  endfunction

  task run();
    longint first;
    bht_event events[$];
    int count = 26;
    int flagged;
    int upset_at[3] = '{2, 9, 16};
    int check_bits[3] = '{0, 1, 2};
    bit [31:0] data;
    start_table_test(first, 0);
    for (int i = 0; i < count; i++) events.push_back(env.gen.physics_event(4, 1, 3, 40));
    send_all(first, events);

    foreach (upset_at[n]) begin
      int j = upset_at[n];
      int link, slot, pair, index;
      bht_stub stub = null;
      word_t entry;
      bit [15:0] addr;

      // an entry that the event looks up, with two bits inverted
      env.wait_until(flip_cycle(period_start(first, j)));
      for (int tries = 0; tries < 1000; tries++) begin
        link = $urandom % NumLinks;
        slot = $urandom % StubsPerFrame;
        stub = events[j].slots[link][slot];
        if (stub != null && can_flip(link / 2, entry_index(link, stub.module_id))) break;
        stub = null;
      end
      if (stub == null) begin
        env.fail($sformatf("no entry of event %0d to upset", j));
        continue;
      end
      pair  = link / 2;
      index = entry_index(link, stub.module_id);
      entry = env.detector.by_entry[pair][index].entry();
      addr  = 16'(AddrLutBase + AddrLutPairStride * pair + 8 * index);
      env.table_flip(pair, index, random_mask(2, check_bits[n]));

      // software finds it, reads it with an error and rewrites it three events later
      env.wait_until(period_start(first, j + 2));
      env.read(AddrTableError, data);
      if (data != {1'b1, 19'b0, 4'(pair), 8'(index)})
        env.fail($sformatf(
                 "TABLE_ERROR reads %h after an uncorrectable find in pair %0d entry %0d",
                 data,
                 pair,
                 index
                 ));
      env.read(addr + 4, data, 0, 1);
      env.wait_until(period_start(first, j + 3) + 4);
      env.write_entry(pair, index, entry);
    end
    env.drain();

    check_clean(events);
    flagged = check_flags(events);
    if (flagged == 0) env.fail("no event carried the trailer table error");
    check_table_registers("after double-bit upsets and rewrites");
    env.write(AddrCtrl, 32'h4);
    check_table_registers("after a counter clear", 0, 0, 0, 0, 0);
    $display("table_upset_double: %0d events of %0d flagged", flagged, count);
  endtask
endclass

// the scrubber corrects upsets of unused entries within a sweep, unlocked and locked
class bht_scrub_sweep_test extends bht_table_test;
  int pending_pair[$];
  int pending_index[$];
  longint pending_deadline[$];
  int corrected;

  function new(bht_env env);
    super.new(env, "table_scrub_sweep");
  endfunction

  // one single-bit upset per pair with none outstanding
  task flip_pairs(longint bound);
    for (int pair = 0; pair < NumPairs; pair++) begin
      int index;
      bit busy = 0;
      foreach (pending_pair[i]) if (pending_pair[i] == pair) busy = 1;
      if (busy) continue;
      index = unused_index(pair);
      if (!can_flip(pair, index)) continue;
      env.table_flip(pair, index, random_mask(1, $urandom % 3 == 0));
      pending_pair.push_back(pair);
      pending_index.push_back(index);
      pending_deadline.push_back(env.cycle + bound);
    end
  endtask

  // corrected upsets leave the list, and the RAM model agrees once the write is three cycles old
  task check_pending();
    int keep_pair[$], keep_index[$];
    longint keep_deadline[$];
    foreach (pending_pair[i]) begin
      bht_model_table t = env.model.table_state;
      if (t.outcome_of(
              pending_pair[i], pending_index[i]
          ) == BhtModelEccClean && !(t.wb_valid[pending_pair[i]] &&
                                     t.wb_index[pending_pair[i]] == pending_index[i])) begin
        corrected++;
        continue;
      end
      if (env.cycle > pending_deadline[i]) begin
        env.fail($sformatf(
                 "pair %0d entry %0d not corrected by cycle %0d",
                 pending_pair[i],
                 pending_index[i],
                 pending_deadline[i]
                 ));
        continue;
      end
      keep_pair.push_back(pending_pair[i]);
      keep_index.push_back(pending_index[i]);
      keep_deadline.push_back(pending_deadline[i]);
    end
    pending_pair = keep_pair;
    pending_index = keep_index;
    pending_deadline = keep_deadline;
  endtask

  task run_for(longint cycles, longint bound, int flip_every);
    longint stop = env.cycle + cycles;
    while (env.cycle < stop) begin
      if ($urandom % flip_every == 0) flip_pairs(bound);
      env.wait_cycles(5);
      check_pending();
    end
  endtask

  // clean entries with no write-back on its way
  task compare_rams(string what);
    env.wait_cycles(4);
    for (int n = 0; n < 40; n++) begin
      int pair = $urandom % NumPairs;
      int index = $urandom % 256;
      bht_model_table t = env.model.table_state;
      if (t.outcome_of(pair, index) != BhtModelEccClean || t.wb_valid[pair]) continue;
      expect_stored(pair, index, what);
    end
  endtask

  task run();
    longint first, next;
    bht_event events[$];
    int double_pair = 4;
    int double_index;
    bit [31:0] data;
    longint unlocked_bound = 256 + 8;
    longint locked_bound = 65 * PeriodCycles + 8;

    // unlocked, every cycle free
    env.wait_until(env.reset_to[0] + 3);
    env.program_all_tables();
    env.commit(env.detector.cfg);
    env.scrub_enable(1);
    run_for(1200, unlocked_bound, 20);
    env.wait_cycles(int'(unlocked_bound));
    check_pending();
    compare_rams("unlocked");

    // an uncorrectable entry is found on every sweep and never written back
    double_index = unused_index(double_pair);
    while (!can_flip(double_pair, double_index)) env.wait_cycles(1);
    env.table_flip(double_pair, double_index, random_mask(2, 1));
    env.wait_cycles(600);
    read_exact(AddrTableError, data, "TABLE_ERROR");
    if (data != {1'b1, 19'b0, 4'(double_pair), 8'(double_index)})
      env.fail($sformatf(
               "TABLE_ERROR reads %h, expected pair %0d entry %0d", data, double_pair, double_index
               ));
    env.write_entry(double_pair, double_index, {$urandom, $urandom});

    // a cleared enable stops the sweep and keeps the pointer
    env.scrub_enable(0);
    env.wait_cycles(20);
    expect_register(AddrSweepCount, -1, "sweeps with the scrubber stopped");
    env.wait_cycles(400);
    expect_register(AddrSweepCount, -1, "sweeps after 400 cycles stopped");
    expect_register(AddrScrub, 0, "SCRUB");
    env.scrub_enable(1);

    // locked, four free cycles a period
    first = env.lock_at(env.next_start()) + PeriodCycles;
    for (int i = 0; i < 140; i++) events.push_back(env.gen.physics_event(3, 0, 0, 30));
    send_all(first, events);
    env.wait_until(first);
    run_for(PeriodCycles * 70, locked_bound, 40);
    run_for(first + PeriodCycles * (events.size() - 1) - env.cycle, locked_bound, 1 << 30);
    env.drain();
    check_pending();
    compare_rams("locked");
    check_clean(events);

    // unlocked again after a re-lock, which leaves the scrubber alone and cuts the frame of an
    // empty event
    env.monitor.allow_cut = 1;
    env.write(AddrCtrl, 32'h2);
    env.wait_cycles(4);
    run_for(800, unlocked_bound, 20);
    env.wait_cycles(int'(unlocked_bound));
    check_pending();
    if (pending_pair.size() != 0)
      env.fail($sformatf("%0d upsets left uncorrected", pending_pair.size()));
    env.scrub_enable(0);
    env.wait_cycles(20);
    check_table_registers("after the sweeps");
    expect_register(AddrScrub, 0, "SCRUB");
    $display("table_scrub_sweep: %0d upsets corrected by the scrubber, %0d sweeps", corrected,
             env.model.count_low[bht_model::CountSweeps]);
  endtask
endclass

// every row of the requests that meet on the table
class bht_table_collisions_test extends bht_table_test;
  function new(bht_env env);
    super.new(env, "table_collisions");
  endfunction

  // an entry value that differs from the module's in its bend scale
  function word_t changed(word_t entry);
    entry[1:0] = entry[1:0] ^ 2'b01;
    return entry;
  endfunction

  // apb write of an entry whose high word starts its access in cycle a
  task write_at(int pair, int index, word_t entry, longint a);
    bit [31:0] data = entry[31:0];
    bht_apb_item item;
    register_at(1, table_addr(pair, index, 0), a - 3, data);
    item = item_of(1, table_addr(pair, index, 1), entry[63:32]);
    access_at(item, a);
  endtask

  task run();
    longint first, t0;
    bht_event events[$];
    bht_module m[6];
    int link[6];
    int pair[6];
    int index[6];
    word_t value;
    bht_apb_item item;
    longint corrections;
    bit [31:0] data;
    start_table_test(first, 1);
    for (int i = 0; i < 16; i++) events.push_back(env.gen.physics_event(2, 0, 0, 20));

    // A: stub cycle 0; B: stub cycle 31; B2: stub cycle 30; C: stub cycle 1, far from the
    // scrub pointer;
    // D: stub cycles 2, 10 of one entry and 6 of another, then stub cycle 0 of the other
    link[0] = 2 * 1;
    link[1] = 2 * 2 + 1;
    link[2] = 2 * 3;
    link[3] = 2 * 5 + 1;
    link[4] = 2 * 7;
    link[5] = 2 * 7;
    foreach (m[n]) begin
      m[n] = module_on(link[n]);
      if (n == 5) while (m[5].local_id == m[4].local_id) m[5] = module_on(link[5]);
      pair[n]  = link[n] / 2;
      index[n] = entry_index(link[n], m[n].local_id);
    end
    place(events[1], link[0], 0, m[0]);
    place(events[3], link[1], 15, m[1]);
    place(events[5], link[2], 15, m[2]);
    place(events[7], link[3], 0, m[3]);
    place(events[9], link[4], 1, m[4]);
    place(events[9], link[5], 3, m[5]);
    events[9].slots[link[4]][5] = events[9].slots[link[4]][1];
    place(events[10], link[5], 0, m[5]);
    send_all(first, events);

    // A: the apb write takes the first free cycle and cancels the pending write-back
    t0 = period_start(first, 1);
    env.wait_until(flip_cycle(t0));
    flip_checked(pair[0], index[0], random_mask(1));
    value = changed(m[0].entry());
    write_at(pair[0], index[0], value, lookup_cycle(t0, 8));
    env.wait_cycles(4);
    expect_stored(pair[0], index[0], "apb write over a pending write-back");
    if (env.model.table_state.stored[pair[0]][index[0]] != bht_model_ecc::encode(value))
      env.fail("the model did not keep the apb data over a pending write-back");

    // B: the apb write lands one cycle after the read of stub cycle 31
    t0 = period_start(first, 3);
    env.wait_until(flip_cycle(t0));
    flip_checked(pair[1], index[1], random_mask(1, 1));
    write_at(pair[1], index[1], changed(m[1].entry()), lookup_cycle(t0, 20));
    env.wait_cycles(4);
    expect_stored(pair[1], index[1], "apb write one cycle after a read");

    // B2: two cycles after the read of stub cycle 30
    t0 = period_start(first, 5);
    env.wait_until(flip_cycle(t0));
    flip_checked(pair[2], index[2], random_mask(1));
    write_at(pair[2], index[2], changed(m[2].entry()), lookup_cycle(t0, 20));
    env.wait_cycles(4);
    expect_stored(pair[2], index[2], "apb write two cycles after a read");

    // C: apb read, write-back and scrub read in the free cycles, in that order
    t0 = period_start(first, 7);
    env.wait_until(period_start(first, 6) + FirstLookup + 2);
    env.scrub_enable(1);
    env.wait_until(flip_cycle(t0));
    flip_checked(pair[3], index[3], random_mask(1));
    item = item_of(0, table_addr(pair[3], (index[3] + 128) % 256, 1));
    fork
      access_at(item, lookup_cycle(t0, 10));
      begin
        env.wait_until(lookup_cycle(t0, LookupCycles - 1));
        expect_stored(pair[3], index[3], "write-back waiting behind the apb access");
        env.wait_until(lookup_cycle(t0, LookupCycles + 4));
        expect_stored(pair[3], index[3], "write-back after the apb access");
      end
    join
    env.wait_until(period_start(first, 8) + FirstLookup + 2);
    env.scrub_enable(0);

    // D: a second find of the pending entry and a find of another entry queue nothing
    t0 = period_start(first, 9);
    env.wait_until(flip_cycle(t0));
    flip_checked(pair[4], index[4], random_mask(1));
    flip_checked(pair[5], index[5], random_mask(1, 1));
    env.wait_until(lookup_cycle(t0, LookupCycles + 3));
    expect_stored(pair[4], index[4], "entry written back");
    expect_stored(pair[5], index[5], "entry found while another write-back was pending");
    if (env.model.table_state.outcome_of(pair[5], index[5]) != BhtModelEccSingle)
      env.fail("the model wrote back an entry found while another write-back was pending");
    env.wait_until(period_start(first, 11) + FirstLookup + 2);
    expect_stored(pair[5], index[5], "entry written back after its next find");

    env.drain();
    check_clean(events);
    check_table_registers("after the collisions", 3, 0, 0);
  endtask
endclass

// two lookups of one upset entry at the end of an event are written back and counted once
class bht_table_double_find_test extends bht_table_test;
  function new(bht_env env);
    super.new(env, "table_double_find");
  endfunction

  task run();
    longint first;
    bht_event events[$];
    int cases = 4;
    start_table_test(first, 0);
    for (int i = 0; i < 3 * cases + 2; i++) events.push_back(env.gen.physics_event(3, 0, 0, 20));

    // stub cycles 29 and 31, or 28 and 30, the slots 15 and 16 of one link
    for (int n = 0; n < cases; n++) begin
      int link = 2 * (2 * n + 1) + (n % 2 == 0 ? 1 : 0);
      bht_module m = module_on(link);
      place(events[3*n+1], link, 14, m);
      events[3*n+1].slots[link][15] = events[3*n+1].slots[link][14];
    end
    send_all(first, events);

    for (int n = 0; n < cases; n++) begin
      int link = 2 * (2 * n + 1) + (n % 2 == 0 ? 1 : 0);
      bht_stub stub = events[3*n+1].slots[link][14];
      int index = entry_index(link, stub.module_id);
      longint t0 = period_start(first, 3 * n + 1);
      env.wait_until(flip_cycle(t0));
      flip_checked(link / 2, index, random_mask(1, n >= 2));
      env.wait_until(t0 + 2 * PeriodCycles);
      expect_stored(link / 2, index, "entry after two finds");
      expect_register(AddrCorrectionCount, n + 1, $sformatf("table corrections after case %0d", n));
    end
    env.drain();
    check_clean(events);
    check_table_registers("after the double finds", cases, 0, 0);
  endtask
endclass

// completion cycles of table reads and writes from every phase of the period
class bht_table_read_timing_test extends bht_table_test;
  function new(bht_env env);
    super.new(env, "table_read_timing");
  endfunction

  task run();
    longint first, a;
    bht_event events[$];
    bht_apb_item item;
    bit [31:0] data;
    word_t written[int];
    int pair, index;
    bit two_bits;

    // unlocked
    env.wait_until(12);
    for (int i = 0; i < 4; i++) begin
      pair = 2 * i;
      index = unused_index(pair);
      data = $urandom;
      a = env.cycle + 6;
      register_at(1, table_addr(pair, index, 0), a, data);
      written[256*pair+index][31:0] = data;
      item = item_of(1, table_addr(pair, index, 1), $urandom);
      written[256*pair+index][63:32] = item.wdata;
      timed_access(item, a + 2 + i % 2, 0, 0, 0, "unlocked write");
      item = item_of(0, table_addr(pair, index, i % 2));
      timed_access(item, env.cycle + 2, 0, 0, 0, "unlocked read");
      if (item.rdata != written[256*pair+index][32*(i%2)+:32])
        env.fail($sformatf("unlocked read %h returned %h", item.addr, item.rdata));
    end

    // locked, a write and a read from every phase
    start_table_test(first, 0);
    for (int i = 0; i < 4 * PeriodCycles + 8; i++)
      events.push_back(env.gen.physics_event(3, 0, 0, 30));
    send_all(first, events);
    for (int phase = 0; phase < PeriodCycles; phase++) begin
      pair = phase % NumPairs;
      index = unused_index(pair);
      a = period_start(first, 4 * phase) + phase;
      data = $urandom;
      register_at(1, table_addr(pair, index, 0), a - 3, data);
      written[256*pair+index][31:0] = data;
      item = item_of(1, table_addr(pair, index, 1), $urandom);
      written[256*pair+index][63:32] = item.wdata;
      timed_access(item, a, first, 1, 0, $sformatf("write at phase %0d", phase));

      // some reads find the entry with one bit inverted, others with two
      a = period_start(first, 4 * phase + 2) + phase;
      two_bits = 0;
      if (phase % 3 == 1 || phase % 5 == 2) begin
        env.wait_until(a - 8);
        if (can_flip(pair, index)) begin
          two_bits = phase % 5 == 2;
          env.table_flip(pair, index, random_mask(two_bits ? 2 : 1, phase % 2));
        end
      end
      item = item_of(0, table_addr(pair, index, phase % 2));
      timed_access(item, a, first, 1, two_bits, $sformatf("read at phase %0d", phase));
      if (!two_bits && item.rdata != written[256*pair+index][32*(phase%2)+:32])
        env.fail($sformatf("read %h at phase %0d returned %h", item.addr, phase, item.rdata));
      if (two_bits) env.write_entry(pair, index, written[256*pair+index]);
    end
    env.drain();
    check_clean(events);
    check_table_registers("after the timed accesses");
  endtask
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on DECLFILENAME
// verilator lint_on UNUSEDSIGNAL
