// cycle arithmetic mixes int and longint on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// A reset that meets a table write may leave either the old or the new word in the entry. The test
// reads the word from the RAM model after the reset, checks that it is one of the two with its own
// check bits, and hands the one it found to the model. A write whose table cycle ended before
// rst_ni fell must have taken.
virtual class bht_reset_table_test extends bht_table_test;
  longint lock_point;
  bit traffic_locked;
  int traffic_generation;
  bht_event reserved[longint];
  int outcomes[string];

  function new(bht_env env, string name);
    super.new(env, name);
  endfunction

  static function bit [CodeWidth-1:0] code_of(word_t entry);
    return {spec_check_bits(entry), entry};
  endfunction

  // the fall of rst_ni, late in the cycle more often than not
  function int draw_step();
    int roll = urange(0, 9);
    if (roll < 3) return 9;
    if (roll < 5) return 8;
    return urange(1, 7);
  endfunction

  function void tally(string outcome);
    outcomes[outcome] = outcomes.exists(outcome) ? outcomes[outcome] + 1 : 1;
  endfunction

  function string tallies();
    string line = "";
    foreach (outcomes[key]) line = {line, $sformatf(", %0d %s", outcomes[key], key)};
    return line;
  endfunction

  function int used_index(int pair);
    for (int n = 0; n < 1000; n++) begin
      int index = urange(0, 255);
      if (env.detector.by_entry[pair][index] != null) return index;
    end
    return urange(0, 255);
  endfunction

  // traffic

  // a full event every period from a new lock point, or the one reserved for that period start
  task start_traffic();
    lock_point = env.lock_at(env.next_start());
    traffic_generation++;
    fork
      begin
        int generation = traffic_generation;
        longint base = lock_point;
        for (int k = 1; generation == traffic_generation; k++) begin
          longint t0 = base + PeriodCycles * k;
          env.wait_until(t0 - 3 * PeriodCycles);
          if (generation != traffic_generation) break;
          env.send(t0, reserved.exists(t0) ? reserved[t0] : env.gen.full_event(urange(0, 8)));
        end
      end
    join_none
    env.wait_until(lock_point + 2 * Skew + 2);
    if (!env.model.locked || (env.model.next_t0 - lock_point) % PeriodCycles != 0)
      env.fail($sformatf("the timer did not lock to the cluster at %0d", lock_point));
    traffic_locked = 1;
  endtask

  // every link quiet from the next cycle, so the timer stays unlocked after the reset
  function void stop_traffic();
    traffic_generation++;
    traffic_locked = 0;
    for (int l = 0; l < NumLinks; l++) env.phy.cut(l, env.cycle + 2);
    env.phy.last_cycle = env.cycle;
  endfunction

  function bit table_free(longint t);
    return !traffic_locked || !table_busy_at(lock_point + PeriodCycles, t);
  endfunction

  // first free cycle of a table access whose first access cycle is a
  function longint free_after(longint a);
    longint f = a + 1;
    while (!table_free(f)) f++;
    return f;
  endfunction

  // table checks

  // the word that a reset left in an entry, either of two, becomes the model's
  task settle(int pair, int index, bit [CodeWidth-1:0] old_word, bit [CodeWidth-1:0] new_word,
              string what, output bit [CodeWidth-1:0] seen);
    logic [CodeWidth-1:0] word;
    env.table_peek(pair, index, word);
    seen = word;
    if (word === old_word) tally({what, " not done"});
    else if (word === new_word) tally({what, " done"});
    else
      env.fail($sformatf(
               "%s: pair %0d entry %0d holds %h after the reset, neither %h nor %h",
               what,
               pair,
               index,
               word,
               old_word,
               new_word
               ));
    env.model.table_settle(pair, index, seen);
  endtask

  // the write took at the edge that ended its table cycle, before the fall
  task settle_written(int pair, int index, bit [CodeWidth-1:0] new_word, string what,
                      output bit [CodeWidth-1:0] seen);
    logic [CodeWidth-1:0] word;
    env.table_peek(pair, index, word);
    seen = new_word;
    if (word === new_word) tally({what, " done before the reset"});
    else
      env.fail($sformatf(
               "%s: pair %0d entry %0d holds %h after the reset, expected the new word %h",
               what,
               pair,
               index,
               word,
               new_word
               ));
    env.model.table_settle(pair, index, seen);
  endtask

  // the word that a fall at r left in an entry whose write has its first access cycle a and its
  // table cycle f: the old word before a, the new one after f and either in between
  task settle_at(int pair, int index, bit [CodeWidth-1:0] old_word, bit [CodeWidth-1:0] new_word,
                 longint a, longint f, longint r, string what, output bit [CodeWidth-1:0] seen);
    if (r > f) settle_written(pair, index, new_word, what, seen);
    else if (r >= a) settle(pair, index, old_word, new_word, what, seen);
    else seen = old_word;
  endtask

  task expect_word(int pair, int index, bit [CodeWidth-1:0] expected, string what);
    logic [CodeWidth-1:0] word;
    env.table_peek(pair, index, word);
    if (word !== expected)
      env.fail($sformatf(
               "%s: pair %0d entry %0d holds %h, expected %h", what, pair, index, word, expected));
  endtask

  // every entry of every pair against the model, check bits included
  task check_all_entries(string what);
    int wrong = 0;
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int index = 0; index < 256; index++) begin
        logic [CodeWidth-1:0] word;
        env.table_peek(pair, index, word);
        if (word !== env.model.table_state.stored[pair][index]) begin
          if (wrong < 4)
            env.fail($sformatf(
                     "%s: pair %0d entry %0d holds %h, model %h",
                     what,
                     pair,
                     index,
                     word,
                     env.model.table_state.stored[pair][index]
                     ));
          wrong++;
        end
      end
    end
    if (wrong > 4) env.fail($sformatf("%s: %0d entries differ from the model", what, wrong));
  endtask

  // every entry of a pair over apb, both halves of one of them, compared by the environment
  task read_pair(int pair, int index);
    bit [31:0] data;
    for (int i = 0; i < 256; i++) begin
      env.read(table_addr(pair, i, i % 2), data);
      if (i == index) env.read(table_addr(pair, i, !(i % 2)), data);
    end
  endtask

  task check_after_reset(string what, int corrections = 0);
    expect_register(AddrScrub, 0, {what, ", SCRUB"});
    check_table_registers(what, corrections, 0, 0, -1, 0);
  endtask

  task start_reset_test();
    env.watchdog_limit = 1000000;
    env.monitor.allow_cut = 1;
    env.model.keep_history = 1;
    env.wait_until(env.reset_to[0] + 3);
    env.program_all_tables();
    env.commit(env.detector.cfg);
  endtask

  // whole events after the last reset, checked by the scoreboard and for latency
  task final_traffic(string what);
    longint   first;
    bht_event events[$];
    env.commit(env.detector.cfg);
    first = env.lock_at(env.next_start()) + PeriodCycles;
    for (int i = 0; i < 12; i++) events.push_back(env.gen.full_event(urange(0, 8)));
    send_all(first, events);
    env.drain();
    check_clean(events);
    check_all_entries({what, ", after the last events"});
  endtask
endclass

// table writes met by a reset, unlocked and under traffic, with the master holding or dropping
// the write over the reset, where a held high word finds the holding register empty
class bht_table_write_reset_test extends bht_reset_table_test;
  localparam int Trials = 32;

  function new(bht_env env);
    super.new(env, "table_write_reset");
  endfunction

  task trial(int n, bit locked);
    int pair, index, step, length, kind;
    bit hold, used;
    word_t old_entry, new_entry;
    bit [CodeWidth-1:0] old_code, new_code, seen, expected;
    bit [31:0] low;
    longint a, f, r, first_out;
    bht_apb_item item;
    string what;

    env.commit(env.detector.cfg);
    if (locked) start_traffic();
    if ($urandom % 2) env.scrub_enable(1);

    // entry and its new value, a small change for a module in use
    pair  = urange(0, NumPairs - 1);
    used  = $urandom % 2;
    index = used ? used_index(pair) : urange(0, 255);
    if (env.model.table_state.outcome_of(pair, index) != BhtModelEccClean)
      env.fail($sformatf("pair %0d entry %0d is not clean before trial %0d", pair, index, n));
    old_code = env.model.table_state.stored[pair][index];
    old_entry = old_code[63:0];
    new_entry = used ? old_entry ^ word_t'(urange(1, 3)) : {$urandom, $urandom};
    new_code = code_of(new_entry);

    // first access cycle of the high word, its free cycle and the reset around them
    a = env.cycle + urange(10, 10 + PeriodCycles);
    if (locked && a < lock_point + PeriodCycles) a += PeriodCycles;
    f = free_after(a);
    kind = urange(0, 9);
    case (kind)
      0: r = a - urange(1, 2);
      1, 2: r = f > a + 1 ? urange(a + 1, f - 1) : a;
      3: r = a;
      4, 5: r = f;
      6, 7: r = f + 1;
      default: r = f + 2;
    endcase
    step = draw_step();
    length = urange(1, 6);
    first_out = r + length + 2;
    hold = $urandom % 2;
    env.apb_drop_in_reset = !hold;
    env.schedule_reset_step(r, r + length, step);
    what = $sformatf(
        "trial %0d (%s, pair %0d entry %0d, first access %0d, free cycle %0d, reset at %0d step %0d for %0d, %s)",
        n,
        locked ? "locked" : "unlocked",
        pair,
        index,
        a,
        f,
        r,
        step,
        length,
        hold ? "held" : "dropped"
    );

    item = item_of(1, table_addr(pair, index, 1), new_entry[63:32]);
    fork
      begin
        env.wait_until(r);
        if (locked) stop_traffic();
      end
      begin
        env.wait_until(first_out);
        settle_at(pair, index, old_code, new_code, a, f, r, "write", seen);
        env.wait_until(first_out + 1);
        expect_word(pair, index, seen, {what, ", first cycle out of reset"});
      end
      begin
        low = new_entry[31:0];
        register_at(1, table_addr(pair, index, 0), a - 3, low);
        access_at(item, a);
      end
    join
    env.apb_drop_in_reset = 0;

    // a write done before the reset, dropped in it, or held over it and refused
    if (item.dropped) begin
      if (hold) env.fail({what, ": the held write was dropped"});
      expected = seen;
    end else if (item.done_cycle < r) begin
      if (item.done_cycle != f + 1)
        env.fail($sformatf("%s: completed at %0d, expected %0d", what, item.done_cycle, f + 1));
      expected = new_code;
    end else begin
      if (item.done_cycle != first_out)
        env.fail($sformatf(
                 "%s: held write completed at %0d, expected %0d", what, item.done_cycle, first_out
                 ));
      if (!item.slverr) env.fail({what, ": held write completed without PSLVERR"});
      expected = seen;
    end
    env.wait_cycles(4);
    expect_word(pair, index, expected, what);
    check_all_entries(what);
    read_pair(pair, index);
    check_after_reset(what);
  endtask

  task run();
    start_reset_test();
    for (int n = 0; n < Trials; n++) trial(n, n % 2);
    final_traffic("table_write_reset");
    $display(
        "table_write_reset: %0d resets around table writes, %0d writes dropped by the master%s",
        Trials, env.apb_dropped, tallies());
  endtask
endclass

// resets around the write-back of a single-bit upset, found by the scrubber while the timer is
// unlocked or by a lookup under traffic
class bht_writeback_reset_test extends bht_reset_table_test;
  localparam int Trials = 20;
  localparam int TableCountDelay = bht_model::TableCountDelay;

  function new(bht_env env);
    super.new(env, "writeback_reset");
  endfunction

  // a reset around the write-back's free cycle wb, whose find comes at cycle found
  function longint reset_cycle(longint found, longint wb);
    case (urange(
        0, 9
    ))
      0: return found - urange(0, 1);
      1, 2, 3: return wb > found + 1 ? urange(found + 1, wb - 1) : wb;
      4, 5: return wb;
      6, 7: return wb + 1;
      default: return wb + 2;
    endcase
  endfunction

  // the entry after the reset, then read over apb, which corrects it if the reset kept the upset
  task check_entry(int pair, int index, bit [CodeWidth-1:0] good_code,
                   bit [CodeWidth-1:0] upset_code, longint r, longint wb, string what);
    bit [CodeWidth-1:0] seen;
    bit [31:0] data;
    bit kept;
    if (r == wb + 1) tally("falls in the cycle after the write-back");
    settle_at(pair, index, upset_code, good_code, 0, wb, r, "write-back", seen);
    kept = seen == upset_code;
    check_all_entries(what);
    check_after_reset(what);
    env.read(table_addr(pair, index, 0), data);
    env.read(table_addr(pair, index, 1), data);
    env.wait_cycles(8);
    expect_word(pair, index, good_code, {what, ", after an apb read"});
    expect_register(AddrCorrectionCount, kept, {what, ", table corrections after the read"});
    read_pair(pair, index);
  endtask

  // the scrubber starts again at entry 0, so the nine pairs finish a sweep together 256 cycles
  // after the enable
  task check_sweep(string what);
    bit [31:0] data;
    longint c = env.cycle + 6;
    data = 1;
    register_at(1, AddrScrub, c, data);
    register_at(0, AddrSweepCount, c + 250, data);
    if (data != 0) env.fail($sformatf("%s: %0d sweeps 250 cycles after the enable", what, data));
    register_at(0, AddrSweepCount, c + 256 + TableCountDelay, data);
    if (data != NumPairs)
      env.fail($sformatf("%s: %0d sweeps after the first, expected %0d", what, data, NumPairs));
    data = 0;
    register_at(1, AddrScrub, env.cycle + 3, data);
  endtask

  task unlocked_trial(int n);
    int pair, index, distance, step, length;
    bit [CodeWidth-1:0] good_code, upset_code, mask;
    bit [31:0] data;
    bit blocked;
    longint c, scrubbed, wb, r;
    bht_apb_item item;
    string what;

    // an upset ahead of the scrub pointer
    env.commit(env.detector.cfg);
    pair = urange(0, NumPairs - 1);
    do begin
      distance = urange(10, 100);
      index = (env.model.table_state.scrub_pointer[pair] + distance) % 256;
    end while (!can_flip(
        pair, index
    ));
    good_code = env.model.table_state.stored[pair][index];
    mask = random_mask(1, $urandom % 4 == 0);
    upset_code = good_code ^ mask;
    env.table_flip(pair, index, mask);

    // scrub reads from c + 1, one entry a cycle, and an apb read can take the write-back's cycle
    c = env.cycle + 8;
    scrubbed = c + 1 + distance;
    wb = scrubbed + 3;
    blocked = $urandom % 2;
    if (blocked) wb++;
    r = reset_cycle(scrubbed + 2, wb);
    step = draw_step();
    length = urange(1, 6);
    env.schedule_reset_step(r, r + length, step);
    what = $sformatf(
        "unlocked trial %0d (pair %0d entry %0d, scrub read %0d, write-back %0d, reset at %0d step %0d for %0d)",
        n,
        pair,
        index,
        scrubbed,
        wb,
        r,
        step,
        length
    );

    data = 1;
    register_at(1, AddrScrub, c, data);
    item = item_of(0, table_addr(pair, (index + 128) % 256, 0));
    fork
      if (blocked) access_at(item, wb - 2);
      env.wait_until(r + length + 3);
    join
    check_entry(pair, index, good_code, upset_code, r, wb, what);
    check_sweep(what);
  endtask

  task locked_trial(int n, output bit done);
    int link, slot, pair, index, step, length;
    bit [CodeWidth-1:0] good_code, upset_code, mask;
    longint t0, found, wb, r;
    bht_event ev;
    string what;
    done = 0;

    // the first lookup of an entry in a reserved event
    env.commit(env.detector.cfg);
    env.scrub_enable(1);
    start_traffic();
    t0 = lock_point + 5 * PeriodCycles;
    ev = env.gen.full_event(urange(2, 8));
    reserved[t0] = ev;
    link = urange(0, NumLinks - 1);
    slot = urange(0, StubsPerFrame - 1);
    if (ev.slots[link][slot] == null) ev.slots[link][slot] = env.detector.noise_stub(link);
    for (int k = 0; k < slot; k++) begin
      if (ev.slots[link][k] != null && ev.slots[link][k].module_id == ev.slots[link][slot].module_id)
        slot = k;
    end
    pair = link / 2;
    index = entry_index(link, ev.slots[link][slot].module_id);
    found = lookup_cycle(t0, 2 * slot + link % 2) + 2;
    wb = found + 1 > t0 + FirstLookup + LookupCycles ? found + 1 : t0 + FirstLookup + LookupCycles;

    env.wait_until(flip_cycle(t0));
    if (!can_flip(pair, index)) begin
      env.wait_until(t0 + PeriodCycles);
      stop_traffic();
      env.reset(urange(1, 4));
      return;
    end
    good_code = env.model.table_state.stored[pair][index];
    mask = random_mask(1, $urandom % 4 == 0);
    upset_code = good_code ^ mask;
    env.table_flip(pair, index, mask);
    r = reset_cycle(found, wb);
    step = draw_step();
    length = urange(1, 6);
    env.schedule_reset_step(r, r + length, step);
    what = $sformatf(
        "locked trial %0d (pair %0d entry %0d, find %0d, write-back %0d, reset at %0d step %0d for %0d)",
        n,
        pair,
        index,
        found,
        wb,
        r,
        step,
        length
    );
    env.wait_until(r);
    stop_traffic();
    env.wait_until(r + length + 3);
    check_entry(pair, index, good_code, upset_code, r, wb, what);
    done = 1;
  endtask

  task run();
    int locked_done = 0;
    start_reset_test();
    for (int n = 0; n < Trials / 2; n++) unlocked_trial(n);
    for (int n = 0, tries = 0; locked_done < Trials / 2 && tries < Trials; tries++, n++) begin
      bit done;
      locked_trial(n, done);
      locked_done += done;
    end
    if (locked_done < Trials / 2)
      env.fail($sformatf(
               "only %0d of %0d locked trials found a clean entry", locked_done, Trials / 2));
    final_traffic("writeback_reset");
    $display("writeback_reset: %0d unlocked and %0d locked resets around a write-back%s",
             Trials / 2, locked_done, tallies());
  endtask
endclass

// register and table accesses in the first cycle out of reset and pending when it ends
class bht_reset_first_access_test extends bht_reset_table_test;
  localparam int Trials = 32;

  function new(bht_env env);
    super.new(env, "reset_first_access");
  endfunction

  function int stage_index();
    return urange(0, NumStageWords - 1);
  endfunction

  task register_trial(int kind, longint r, longint first_out, string what);
    bht_apb_item item;
    bit [31:0] data;
    int word = stage_index();
    longint a;
    case (kind)
      0: a = first_out;
      1: a = first_out;
      2: a = urange(r + 1, first_out - 1);
      default: a = r;
    endcase
    if (kind == 0) begin
      case (urange(
          0, 2
      ))
        0: item = item_of(0, AddrId);
        1: item = item_of(0, AddrScrub);
        default: item = item_of(0, 16'(AddrStageBase + 4 * word));
      endcase
    end else begin
      item = item_of(1, 16'(AddrStageBase + 4 * word), $urandom);
      if ($urandom % 4 == 0) item = item_of(1, AddrScrub, 1);
    end
    access_at(item, a);
    if (item.done_cycle != first_out)
      env.fail($sformatf(
               "%s: register %s %h from cycle %0d completed at %0d, expected %0d",
               what,
               item.write ? "write" : "read",
               item.addr,
               a,
               item.done_cycle,
               first_out
               ));
    if (item.slverr) env.fail({what, ": PSLVERR"});
    if (item.addr == AddrId && item.rdata != SpecIdValue)
      env.fail($sformatf("%s: ID reads %h", what, item.rdata));
    if (!item.write && item.addr == AddrScrub && item.rdata != 0)
      env.fail($sformatf("%s: SCRUB reads %h", what, item.rdata));
    if (item.write) begin
      env.read(item.addr, data);
      if (item.addr == AddrScrub ? data != 1 : data != (item.wdata & bht_model::stage_mask(word)))
        env.fail($sformatf("%s: %h reads %h after a write of %h", what, item.addr, data, item.wdata
                 ));
      if (item.addr == AddrScrub) env.scrub_enable(0);
    end
  endtask

  // a table access in the first cycle out of reset, or one held over the reset
  task table_trial(int kind, int pair, int index, longint r, longint first_out, longint a,
                   string what);
    bht_apb_item item;
    word_t new_entry;
    bit [CodeWidth-1:0] old_code, seen;
    bit [31:0] low;
    bit write = kind == 4 || kind == 6;
    bit low_after = kind == 4 && $urandom % 2;
    bit refused = write && !low_after;
    longint expected;
    old_code = env.model.table_state.stored[pair][index];
    new_entry = {$urandom, $urandom};
    low = new_entry[31:0];
    if (write) item = item_of(1, table_addr(pair, index, 1), new_entry[63:32]);
    else item = item_of(0, table_addr(pair, index, $urandom % 2));

    // a low word written before the reset is lost with it, so only one written in the first cycle
    // out of reset lets the high word through
    if (write && !low_after) register_at(1, table_addr(pair, index, 0), (a < r ? a : r) - 3, low);
    if (low_after) a = first_out + 2;
    fork
      begin
        env.wait_until(r);
        if (traffic_locked) stop_traffic();
      end
      if (write && a < first_out) begin
        env.wait_until(first_out);
        settle(pair, index, old_code, code_of(new_entry), "held write", seen);
        env.wait_until(first_out + 1);
        expect_word(pair, index, seen, {what, ", first cycle out of reset"});
      end
      begin
        if (low_after) register_at(1, table_addr(pair, index, 0), first_out, low);
        access_at(item, a);
      end
    join
    expected = (a < first_out ? first_out : a) + (refused ? 0 : write ? 2 : 4);
    if (item.done_cycle != expected)
      env.fail($sformatf(
               "%s: table %s %h from cycle %0d completed at %0d, expected %0d",
               what,
               write ? "write" : "read",
               item.addr,
               a,
               item.done_cycle,
               expected
               ));
    if (item.slverr != refused)
      env.fail($sformatf("%s: PSLVERR %0d, expected %0d", what, item.slverr, refused));
    env.wait_cycles(3);
    if (low_after) expect_word(pair, index, code_of(new_entry), what);
    else if (write && a < first_out) expect_word(pair, index, seen, what);
    else expect_word(pair, index, old_code, what);
  endtask

  task trial(int n);
    int kind = n % 8;
    int pair = urange(0, NumPairs - 1);
    int index = unused_index(pair);
    int step = draw_step();
    int length = urange(1, 6);
    bit locked = kind >= 6 || $urandom % 3 == 0;
    longint r, a, f, first_out;
    string what;

    env.commit(env.detector.cfg);
    if (locked) start_traffic();

    // a held table access waits for a free cycle when the reset comes
    a = env.cycle + urange(12, 12 + PeriodCycles);
    if (kind >= 6) begin
      while (free_after(a) == a + 1) a++;
      f = free_after(a);
      r = urange(a, f - 1);
    end else r = a;
    first_out = r + length + 2;
    env.schedule_reset_step(r, r + length, step);
    what = $sformatf(
        "trial %0d (kind %0d, %s, reset at %0d step %0d for %0d, first cycle out of reset %0d)",
        n,
        kind,
        locked ? "locked" : "unlocked",
        r,
        step,
        length,
        first_out
    );
    if (kind < 4) begin
      fork
        begin
          env.wait_until(r);
          if (locked) stop_traffic();
        end
        register_trial(kind, r, first_out, what);
      join
    end else table_trial(kind, pair, index, r, first_out, kind >= 6 ? a : first_out, what);
    tally($sformatf("kind %0d", kind));
    check_all_entries(what);
    check_after_reset(what);
  endtask

  task run();
    start_reset_test();
    for (int n = 0; n < Trials; n++) trial(n);
    final_traffic("reset_first_access");
    $display("reset_first_access: %0d resets with an access at their end%s", Trials, tallies());
  endtask
endclass

// High-word writes that find the holding register emptied by a reset: held by the master over a
// reset that falls in each cycle of the transfer, and issued after a reset that followed the low
// word alone or a whole entry. After each refusal the entry is written again in two halves.
class bht_low_word_reset_test extends bht_reset_table_test;
  localparam int HeldTrials = 15;
  localparam int AfterTrials = 6;

  function new(bht_env env);
    super.new(env, "low_word_reset");
  endfunction

  static function string position_name(int position);
    case (position)
      0: return "setup cycle";
      1: return "first access cycle";
      2: return "waiting";
      3: return "table cycle";
      default: return "completion cycle";
    endcase
  endfunction

  // a new value with a nonzero low word and another high word, a small change of both words for a
  // module in use
  function word_t new_value(int pair, int index, word_t old_entry);
    word_t entry;
    bit used = env.detector.by_entry[pair][index] != null;
    do begin
      if (used) entry = old_entry ^ (word_t'(urange(1, 3)) << 34) ^ word_t'(urange(1, 3));
      else entry = {$urandom, $urandom};
    end while (entry[31:0] == 0 || entry[63:32] == old_entry[63:32]);
    return entry;
  endfunction

  function void pick(output int pair, output int index, input string what);
    pair  = urange(0, NumPairs - 1);
    index = $urandom % 2 ? used_index(pair) : unused_index(pair);
    if (env.model.table_state.outcome_of(pair, index) != BhtModelEccClean)
      env.fail($sformatf("%s: pair %0d entry %0d is not clean", what, pair, index));
  endfunction

  // the environment checks that the refusal comes in the first cycle out of reset
  function void expect_refused(bht_apb_item item, string what, string outcome);
    if (item.dropped) env.fail({what, ": the held high word was dropped"});
    else if (!item.slverr) env.fail({what, ": the held high word completed without PSLVERR"});
    else tally(outcome);
  endfunction

  task write_again(int pair, int index, word_t entry, string what);
    bit [31:0] data;
    env.write_entry(pair, index, entry);
    env.wait_cycles(3);
    expect_word(pair, index, code_of(entry), {what, ", entry written again"});
    env.read(table_addr(pair, index, 0), data);
    env.read(table_addr(pair, index, 1), data);
    tally("entries written again");
  endtask

  // rst_ni falls in one cycle of the high word's transfer, from its setup cycle to its completion
  // cycle, and the master holds the transfer over the reset
  task held_trial(int n);
    int position = n % 5;
    bit locked = position == 2 || (n / 5) % 2 == 1;
    int pair, index, step, length;
    word_t entry;
    bit [CodeWidth-1:0] old_code, seen;
    bit [31:0] low;
    longint a, f, r, first_out;
    bht_apb_item item;
    string what, place;

    env.commit(env.detector.cfg);
    if (locked) start_traffic();
    if ($urandom % 2) env.scrub_enable(1);
    place = position_name(position);
    pick(pair, index, $sformatf("held trial %0d", n));
    old_code = env.model.table_state.stored[pair][index];
    entry = new_value(pair, index, old_code[63:0]);

    // first access cycle a of the high word, its free cycle f and the fall r
    a = env.cycle + urange(10, 10 + PeriodCycles);
    if (locked && a < lock_point + PeriodCycles) a += PeriodCycles;
    if (position == 2) while (free_after(a) == a + 1) a++;
    f = free_after(a);
    case (position)
      0: r = a - 1;
      1: r = a;
      2: r = urange(a + 1, f - 1);
      3: r = f;
      default: r = f + 1;
    endcase
    step = draw_step();
    length = urange(2, 4);
    first_out = r + length + 2;
    env.schedule_reset_step(r, r + length, step);
    what = $sformatf(
        "held trial %0d (%s, %s, pair %0d entry %0d, first access %0d, free cycle %0d, reset at %0d step %0d for %0d)",
        n,
        place,
        locked ? "locked" : "unlocked",
        pair,
        index,
        a,
        f,
        r,
        step,
        length
    );

    item = item_of(1, table_addr(pair, index, 1), entry[63:32]);
    fork
      begin
        env.wait_until(r);
        if (locked) stop_traffic();
      end
      begin
        env.wait_until(first_out);
        settle_at(pair, index, old_code, code_of(entry), a, f, r, "held write", seen);
      end
      begin
        low = entry[31:0];
        register_at(1, table_addr(pair, index, 0), a - 3, low);
        access_at(item, a);
      end
    join

    // the reset emptied the holding register, so the write fails in the first cycle out of reset
    // and the entry keeps what the reset left in it
    expect_refused(item, what, {"refused after a fall in the ", place});
    env.wait_cycles(4);
    expect_word(pair, index, seen, what);
    check_all_entries(what);
    read_pair(pair, index);
    check_after_reset(what);
    write_again(pair, index, entry, what);
  endtask

  // a reset after the low word alone (kind 0) or after a whole entry (kinds 1 and 2), then the
  // high word as a new transfer; kind 2 puts a low word refused for its PSTRB before it, and with
  // relock the timer locks again and the high word starts in a busy table cycle
  task after_trial(int n);
    int kind = n % 3;
    bit relock = n % 2;
    bit locked = $urandom % 2;
    int pair, index, step, length;
    word_t entry, previous;
    bit [CodeWidth-1:0] kept;
    bit [31:0] data;
    longint r, first_out, h;
    string what, earlier, busy;

    env.commit(env.detector.cfg);
    if (locked) start_traffic();
    pick(pair, index, $sformatf("trial %0d after a reset", n));
    earlier = kind == 0 ? "low word" : "whole entry";
    busy = "";
    if (relock) busy = " under traffic";
    previous = env.model.table_state.stored[pair][index][63:0];
    if (kind != 0) previous = new_value(pair, index, previous);
    entry = new_value(pair, index, previous);

    // low word or whole entry, then the fall a few cycles later
    env.wait_cycles(urange(4, 40));
    if (kind == 0) begin
      data = entry[31:0];
      register_at(1, table_addr(pair, index, 0), env.cycle + 2, data);
    end else env.write_entry(pair, index, previous);
    kept = code_of(previous);
    r = env.cycle + urange(2, 6);
    step = draw_step();
    length = urange(2, 4);
    first_out = r + length + 2;
    env.schedule_reset_step(r, r + length, step);
    env.wait_until(r);
    if (locked) stop_traffic();

    if (relock) begin
      env.wait_until(first_out);
      start_traffic();
      h = lock_point + PeriodCycles + FirstLookup + urange(0, LookupCycles - 3);
      while (h < env.cycle + 8) h += PeriodCycles;
    end else h = first_out + (kind == 2 ? 3 : 0) + ($urandom % 2 ? 0 : urange(1, 6));
    what = $sformatf(
        "trial %0d after a reset (%s before it, %s, pair %0d entry %0d, reset at %0d step %0d for %0d, high word from %0d%s)",
        n,
        earlier,
        locked ? "locked" : "unlocked",
        pair,
        index,
        r,
        step,
        length,
        h,
        busy
    );

    if (kind == 2) begin
      data = entry[31:0];
      register_at(1, table_addr(pair, index, 0), h - 3, data, 4'(urange(0, 14)), 1);
    end
    data = entry[63:32];
    register_at(1, table_addr(pair, index, 1), h, data, 4'hF, 1);
    tally($sformatf("refused after a reset, kind %0d%s", kind, busy));
    env.wait_cycles(4);
    expect_word(pair, index, kept, what);
    check_all_entries(what);
    read_pair(pair, index);
    check_after_reset(what);
    write_again(pair, index, entry, what);

    // a locked timer ignores a new cluster, so a reset ends the trial
    if (relock) begin
      stop_traffic();
      env.reset(urange(2, 4));
    end
  endtask

  task run();
    start_reset_test();
    for (int n = 0; n < HeldTrials; n++) held_trial(n);
    for (int n = 0; n < AfterTrials; n++) after_trial(n);
    final_traffic("low_word_reset");
    $display("low_word_reset: %0d high words held over a reset, %0d issued after one%s",
             HeldTrials, AfterTrials, tallies());
  endtask
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on DECLFILENAME
// verilator lint_on UNUSEDSIGNAL
