// test arithmetic mixes int and longint on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// check bits of an entry, from the definition of the code in the specification
function automatic bit [EccWidth-1:0] spec_check_bits(bit [WordWidth-1:0] entry);
  bit [EccWidth-1:0] columns[WordWidth];
  bit [EccWidth-1:0] check = '0;
  int n = 0;
  for (int weight = 3; weight <= 5; weight += 2) begin
    for (int value = 0; value < 256 && n < WordWidth; value++)
    if ($countones(8'(value)) == weight) columns[n++] = 8'(value);
  end
  for (int i = 0; i < WordWidth; i++) if (entry[i]) check ^= columns[i];
  return check;
endfunction

class bht_upset_flip;
  longint at;
  string group;
  int unit;
  int bit_index;
  int copy;
endclass

virtual class bht_upset_test_base extends bht_directed_test;
  // protected register groups of the design
  string timing_groups[$] = '{
      "timer_flush",
      "timer_ready",
      "timer_locked",
      "timer_lock",
      "timer_phase",
      "timer_read_live",
      "timer_period_start",
      "align_event_id",
      "align_first",
      "schedule_event_count",
      "schedule_phase",
      "schedule_live"
  };
  string fifo_groups[$] = '{
      "fifo_read",
      "fifo_tail",
      "fifo_fill",
      "fifo_stored",
      "fifo_head_valid"
  };
  string all_groups[$] = '{
      "staging",
      "active",
      "commit_pending",
      "scrub_enable",
      "low_word",
      "request",
      "write_back_valid",
      "write_back_index",
      "timer_flush",
      "timer_ready",
      "timer_locked",
      "timer_lock",
      "timer_phase",
      "timer_read_live",
      "timer_period_start",
      "align_event_id",
      "align_first",
      "schedule_event_count",
      "schedule_phase",
      "schedule_live",
      "fifo_read",
      "fifo_tail",
      "fifo_fill",
      "fifo_stored",
      "fifo_head_valid"
  };
  bht_upset_flip planned[$];
  int upset_cycles;
  longint last_upset = -1;
  bit flipper_running;

  function new(bht_env env, string name);
    super.new(env, name);
  endfunction

  // an upset that shows in cycle c, counted once however many copies differ then, and told to
  // the model in that cycle
  task note(longint c);
    if (c <= last_upset) return;
    last_upset = c;
    upset_cycles++;
    fork
      begin
        longint at = c;
        env.wait_until(at);
        env.note_upset(at);
      end
    join_none
  endtask

  // the coverage names of the protected groups, none for the aligner's event ID, which the
  // specification does not list as protected
  static function string cover_name(string group);
    if (group inside {"staging", "active"}) return group;
    if (group == "commit_pending") return "commit pending";
    if (group == "scrub_enable") return "scrub enable";
    if (group == "low_word") return "hold";
    if (group inside {"request", "request_code"}) return "table request";
    if (group inside {"write_back_valid", "write_back_index", "write_back_code"})
      return "write back";
    if (group.substr(0, 5) == "timer_") return "timer";
    if (group.substr(0, 8) == "schedule_") return "schedule";
    if (group.substr(0, 4) == "fifo_") return "fifo pointers";
    if (group == "reset_sync") return "reset chains";
    return "";
  endfunction

  function void sample (string group);
    if (cover_name(group) != "") env.coverage.sample_upset(cover_name(group));
  endfunction

  // One copy of one bit of a protected register, -1 draws the bit or the copy. Asked for at the
  // end of cycle c, the flip lands in cycle c + 1, and the call returns before the end of c + 1.
  task flip(string group, int unit = 0, int bit_index = -1, int copy = -1);
    int width = env.upset.reg_width(group, unit);
    if (bit_index < 0) bit_index = urange(0, width - 1);
    if (copy < 0) copy = urange(0, 2);
    if (bit_index >= width) $fatal(1, "%s has no bit %0d", group, bit_index);
    env.upset.reg_flip(group, unit, copy, bit_index);
    note(env.cycle + 1);
    sample (group);
  endtask

  // two flips that land in one cycle
  task flip_two(string group_a, int unit_a, int bit_a, int copy_a, string group_b, int unit_b,
                int bit_b, int copy_b);
    fork
      flip(group_a, unit_a, bit_a, copy_a);
      flip(group_b, unit_b, bit_b, copy_b);
    join
  endtask

  // one flop of one reset-synchronizer chain, counted once when it reaches the chain's output
  task flip_reset(int chain, int stage);
    env.upset.reset_flip(chain, stage);
    note(env.cycle + env.upset.reset_stages() - stage);
    sample ("reset_sync");
  endtask

  // flips at later cycles, made beside the calling thread
  function void plan(longint at, string group, int unit = 0, int bit_index = -1, int copy = -1);
    bht_upset_flip item = new();
    int position = planned.size();
    item.at = at;
    item.group = group;
    item.unit = unit;
    item.bit_index = bit_index;
    item.copy = copy;
    while (position > 0 && planned[position-1].at > at) position--;
    planned.insert(position, item);
  endfunction

  // a planned flip is asked for at the end of the cycle before its own
  task start_flipper();
    if (flipper_running) return;
    flipper_running = 1;
    fork
      forever begin
        while (planned.size() > 0 && planned[0].at <= env.cycle + 1) begin
          bht_upset_flip item = planned.pop_front();
          if (item.at < env.cycle + 1)
            env.fail($sformatf("flip of %s planned for cycle %0d came late", item.group, item.at));
          flip(item.group, item.unit, item.bit_index, item.copy);
        end
        @(env.cycle_done);
      end
    join_none
  endtask

  task wait_flips();
    while (planned.size() > 0) @(env.cycle_done);
  endtask

  // count flips spread over a window, every bit position reached in turn, at least gap apart
  function void plan_spread(string group, int unit, int count, longint from, longint to,
                            int gap = 3);
    int width = env.upset.reg_width(group, unit);
    longint span = (to - from) / count;
    if (span < gap) span = gap;
    for (int n = 0; n < count; n++)
    plan(from + span * n + urange(0, int'(span) - gap), group, unit, (n * width / count + urange(
         0, width / count)) % width);
  endfunction

  function longint period_start(longint first, int n);
    return first + PeriodCycles * n;
  endfunction

  // next period start after cycle c
  function longint next_period(longint first, longint c);
    longint n = (c - first) / PeriodCycles + 1;
    if (c < first) return first;
    return first + PeriodCycles * n;
  endfunction

  task read_upset_count(string what);
    bit [31:0] data;
    env.read(AddrUpsetCount, data);
    $display("%s: %0d upset cycles, corrected-upset counter %0d", what, upset_cycles, data);
  endtask

  // registers other than the counters, which no upset may leave changed
  task read_registers();
    bit [31:0] data;
    for (int i = 0; i < NumStageWords; i++) begin
      env.read(16'(AddrStageBase + 4 * i), data);
      env.read(16'(AddrActiveBase + 4 * i), data);
    end
    env.read(AddrStatus, data);
    env.read(AddrScrub, data);
  endtask

  task read_settings();
    bit [31:0] data;
    read_registers();
    env.read(AddrTableError, data);
    env.read(AddrLockCount, data);
    env.read(AddrEventCount, data);
  endtask

  // every entry of every table, so that the scrubber finds only what the test put there
  task program_all_entries();
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int index = 0; index < 256; index++) begin
        word_t entry = env.detector.table_entry(pair, index);
        bit [15:0] addr = 16'(AddrLutBase + AddrLutPairStride * pair + 8 * index);
        env.post_write(addr, entry[31:0]);
        env.post_write(addr + 4, entry[63:32]);
      end
      env.apb_drain();
    end
  endtask

  function bht_config changed_config();
    bht_config next = env.active.copy();
    case (urange(
        0, 6
    ))
      0: next.k = env.detector.cfg.k + urange(-300, 300);
      1: next.bend_tol = urange(20, 80);
      2: next.peak_threshold = urange(4, 6);
      3: next.min_layers = urange(3, 6);
      4: next.phi_margin = urange(200, 1500);
      5: next.eta_margin = urange(0, 300);
      default: next.vertex_window = urange(0, 20);
    endcase
    return next;
  endfunction

  task commit_now(bht_config next);
    env.write_staging(next);
    env.write(AddrCtrl, 32'h1);
    env.active = next.copy();
  endtask
endclass

// one copy of the staging and active sets under full traffic, then commits while a staging copy
// is upset
class bht_upset_config_test extends bht_upset_test_base;
  function new(bht_env env);
    super.new(env, "upset_config");
  endfunction

  task run();
    longint first;
    int events = 90;
    start(first);
    start_flipper();
    for (int i = 0; i < events; i++)
      env.send(period_start(first, i), env.gen.full_event(urange(0, 12)));

    plan_spread("staging", 0, 24, period_start(first, 1), period_start(first, 25), 5);
    plan_spread("active", 0, 24, period_start(first, 1) + 2, period_start(first, 25) + 2, 5);
    wait_flips();

    // a staging copy upset around the period start that takes a pending commit
    for (int n = 0; n < 12; n++) begin
      bht_config next = changed_config();
      longint t0;
      int offset = n % 4 == 0 ? -1 : n % 4 == 3 ? 1 : 0;
      env.wait_until(period_start(first, 28 + 4 * n) + urange(0, 12));
      commit_now(next);
      t0 = next_period(first, env.cycle);
      if (n % 3 == 2) plan(t0 + offset, "active", 0);
      else plan(t0 + offset, "staging", 0);
      wait_flips();
    end

    // a copy upset in the cycle a staging write completes
    for (int n = 0; n < 4; n++) begin
      bht_config next = changed_config();
      env.wait_until(period_start(first, 78 + 2 * n) + urange(0, 20));
      for (int i = 0; i < NumStageWords; i++) begin
        bht_apb_item item = new();
        item.write = 1;
        item.addr  = 16'(AddrStageBase + 4 * i);
        item.wdata = next.word(i);
        env.apb.post(item);
        if (i == 1 + 4 * n) begin
          while (item.start_cycle == 0) @(env.cycle_done);
          flip("staging", 0);
        end
        while (!item.done) @(env.cycle_done);
      end
      env.write(AddrCtrl, 32'h1);
      env.active = next.copy();
    end

    env.drain();
    read_settings();
    read_upset_count("upset_config");
    read_counters();
  endtask
endclass

// persistent control bits, the low-word holding register and the timing state
class bht_upset_control_test extends bht_upset_test_base;
  function new(bht_env env);
    super.new(env, "upset_control");
  endfunction

  // the low word of an entry, an upset of the holding register, then the high word
  task table_write_upset(int pair, int index, word_t entry);
    bit [15:0] addr = 16'(AddrLutBase + AddrLutPairStride * pair + 8 * index);
    env.write(addr, entry[31:0]);
    env.wait_cycles(urange(0, 3));
    flip("low_word", 0);
    env.wait_cycles(urange(0, 3));
    env.write(addr + 4, entry[63:32]);
  endtask

  task run();
    longint first;
    bit [31:0] data;
    int events = 110;
    env.bring_up();
    program_all_entries();
    env.write(AddrScrub, 32'h1);
    first = env.lock_at(env.next_start()) + PeriodCycles;
    start_flipper();
    for (int i = 0; i < events; i++)
      env.send(period_start(first, i), env.gen.full_event(urange(0, 12)));

    // scrub enable while on, then off
    plan_spread("scrub_enable", 0, 6, period_start(first, 1), period_start(first, 4));
    wait_flips();
    env.write(AddrScrub, 32'h0);
    plan_spread("scrub_enable", 0, 4, period_start(first, 5), period_start(first, 7));
    wait_flips();
    env.write(AddrScrub, 32'h1);

    // commit pending while a commit waits and while none does
    for (int n = 0; n < 8; n++) begin
      bht_config next = changed_config();
      env.wait_until(period_start(first, 9 + 3 * n) + urange(0, 8));
      commit_now(next);
      if (env.cycle + 2 < next_period(first, env.cycle)) flip("commit_pending", 0);
      env.wait_until(next_period(first, env.cycle) + urange(1, 20));
      flip("commit_pending", 0);
    end

    // holding register between the low and the high word, table busy and free
    for (int n = 0; n < 10; n++) begin
      int pair = urange(0, NumPairs - 1);
      int index = urange(0, 255);
      word_t entry = env.detector.table_entry(pair, index);
      if (n % 2 == 1) entry[5:0] = 6'($urandom);
      env.wait_until(period_start(first, 35 + 2 * n) + urange(0, PeriodCycles - 1));
      table_write_upset(pair, index, entry);
      env.read(16'(AddrLutBase + AddrLutPairStride * pair + 8 * index), data);
      env.read(16'(AddrLutBase + AddrLutPairStride * pair + 8 * index + 4), data);
    end

    // event timer and schedule, each bit in turn
    foreach (timing_groups[g]) begin
      int width = env.upset.reg_width(timing_groups[g], 0);
      longint from = env.cycle + 10;
      for (int b = 0; b < width; b++)
      plan(from + 7 * (b + g) + urange(0, 3), timing_groups[g], 0, b);
      wait_flips();
    end

    env.drain();
    read_settings();
    read_upset_count("upset_control");
    read_counters();
  endtask
endclass

// every bit of every sector intake FIFO pointer under full traffic
class bht_upset_fifo_pointers_test extends bht_upset_test_base;
  function new(bht_env env);
    super.new(env, "upset_fifo_pointers");
  endfunction

  task run();
    longint first;
    longint at;
    string groups[$] = fifo_groups;
    int flips;
    start(first);
    start_flipper();
    foreach (groups[g])
      for (int s = 0; s < NumSectors; s++) flips += env.upset.reg_width(groups[g], s);
    env.watchdog_limit = 60000 + 12 * flips + PeriodCycles * 20;
    for (longint c = first; c < first + 12 * flips + 4 * PeriodCycles; c += PeriodCycles)
      env.send(c, env.gen.full_event(urange(0, 12)));

    // flips land in every phase of the period
    at = first + PeriodCycles;
    foreach (groups[g]) begin
      for (int s = 0; s < NumSectors; s++) begin
        for (int b = 0; b < env.upset.reg_width(groups[g], s); b++) begin
          plan(at + urange(0, 4), groups[g], s, b);
          at += 12;
        end
      end
    end
    wait_flips();
    env.drain();
    read_settings();
    read_upset_count("upset_fifo_pointers");
    read_counters();
  endtask
endclass

// each flop of each reset-synchronizer chain under traffic
class bht_upset_reset_chain_test extends bht_upset_test_base;
  function new(bht_env env);
    super.new(env, "upset_reset_chain");
  endfunction

  task run();
    longint first;
    int events = 50;
    int stages;
    bht_config next;
    env.bring_up();
    program_all_entries();
    env.write(AddrScrub, 32'h1);
    first = env.lock_at(env.next_start()) + PeriodCycles;
    next  = changed_config();
    env.write_staging(next);
    for (int i = 0; i < events; i++)
      env.send(period_start(first, i), env.gen.full_event(urange(0, 12)));
    stages = env.upset.reset_stages();
    for (int chain = 0; chain < 3; chain++) begin
      for (int stage = 0; stage < stages; stage++) begin
        env.wait_until(period_start(first, 2 + 4 * (chain * stages + stage)) + urange(
                       0, PeriodCycles - 1));
        flip_reset(chain, stage);
      end
    end
    env.drain();
    read_settings();
    read_upset_count("upset_reset_chain");
    read_counters();
  endtask
endclass

// the corrected-upset counter, one count per cycle with a copy upset
class bht_upset_counter_test extends bht_upset_test_base;
  function new(bht_env env);
    super.new(env, "upset_counter");
  endfunction

  task check_count(string what);
    bit [31:0] data;
    int expected = upset_cycles > 65535 ? 65535 : upset_cycles;
    env.wait_cycles(4);
    env.read(AddrUpsetCount, data);
    if (data != expected)
      env.fail($sformatf(
               "%s: corrected-upset counter %0d after %0d upset cycles", what, data, upset_cycles));
  endtask

  task run();
    longint first;
    bit [31:0] data;
    string groups[$] = all_groups;
    start(first);
    for (int i = 0; i < 30; i++)
      env.send(period_start(first, i), env.gen.full_event(urange(0, 12)));

    // one upset of each group, one at a time
    env.wait_until(period_start(first, 1));
    foreach (groups[g]) begin
      flip(groups[g], urange(0, env.upset.group_units(groups[g]) - 1));
      env.wait_cycles(urange(3, 9));
    end
    check_count("one at a time");

    // two groups, or two bits of one copy of a group, in one cycle count once; two copies of one
    // bit are never upset together, because that is not covered
    for (int n = 0; n < 12; n++) begin
      string a = n % 2 ? "staging" : groups[urange(0, groups.size()-1)];
      string b = n % 2 ? "staging" : groups[urange(0, groups.size()-1)];
      int copy = urange(0, 2);
      int width = env.upset.reg_width(a, 0);
      int bit_index = urange(0, width - 1);
      if (a == b && width > 1)
        flip_two(a, 0, bit_index, copy, a, 0, (bit_index + urange(1, width - 1)) % width, copy);
      else if (a != b)
        flip_two(a, 0, bit_index, copy, b, urange(0, env.upset.group_units(b) - 1), -1, -1);
      else flip(a, 0, bit_index, copy);
      env.wait_cycles(urange(2, 6));
    end
    check_count("two in one cycle");

    // consecutive cycles count once each
    for (int n = 0; n < 20; n++) begin
      flip(groups[n%groups.size()], 0);
      env.wait_cycles(1);
    end
    check_count("consecutive cycles");

    // a read at each distance from an upset, the model says which include it
    for (int d = 0; d < 8; d++) begin
      bht_apb_item item = new();
      env.wait_cycles(6);
      item.write = 0;
      item.addr  = AddrUpsetCount;
      env.apb.post(item);
      env.wait_cycles(d);
      flip("staging", 0);
      while (!item.done) @(env.cycle_done);
    end
    check_count("reads near an upset");

    // saturation, then a clear
    env.drain();
    env.wait_until(env.cycle + 2);
    for (int n = 0; n < 65540 - upset_cycles + 4; n++) begin
      flip(groups[n%groups.size()], 0, -1, n % 3);
      env.wait_cycles(1);
    end
    check_count("saturated");
    env.write(AddrCtrl, 32'h4);
    env.wait_cycles(2);
    env.read(AddrUpsetCount, data);
    if (data != 0) env.fail($sformatf("corrected-upset counter %0d after a clear", data));
    read_counters();
  endtask
endclass

// the held table write and the pending write-back, each field upset while it waits
class bht_table_hold_upset_test extends bht_upset_test_base;
  word_t written[int];
  int touched[int];
  longint first;
  bht_event reserved[longint];
  bit traffic_stop;

  function new(bht_env env);
    super.new(env, "table_hold_upset");
  endfunction

  function word_t expected_entry(int pair, int index);
    if (written.exists(256 * pair + index)) return written[256*pair+index];
    return env.detector.table_entry(pair, index);
  endfunction

  // the ram against the entries written, with the check bits of the specification
  task check_tables();
    bit [31:0] data;
    foreach (touched[key]) begin
      int pair = key / 256;
      int index = key % 256;
      env.read(16'(AddrLutBase + AddrLutPairStride * pair + 8 * index), data);
      env.read(16'(AddrLutBase + AddrLutPairStride * pair + 8 * index + 4), data);
    end
    env.wait_cycles(3 * PeriodCycles);
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int index = 0; index < 256; index++) begin
        bit [CodeWidth-1:0] word;
        word_t entry = expected_entry(pair, index);
        env.upset.table_peek(pair, index, word);
        if (word != {spec_check_bits(entry), entry})
          env.fail($sformatf(
                   "pair %0d entry %0d holds %h, expected %h",
                   pair,
                   index,
                   word,
                   {
                     spec_check_bits(entry), entry
                   }
                   ));
      end
    end
  endtask

  // a full event in every period, sent four periods ahead, or the one that a step has reserved
  task traffic();
    fork
      for (int k = 0; !traffic_stop; k++) begin
        longint t0 = period_start(first, k);
        env.wait_until(t0 - 4 * PeriodCycles);
        env.send(t0, reserved.exists(t0) ? reserved[t0] : env.gen.full_event(urange(0, 12)));
      end
    join_none
  endtask

  // one field of the pending write-back, after a lookup has found an entry with one wrong bit
  task write_back_upset(string field, output bit done);
    int link = urange(0, NumLinks - 1);
    int pair = link / 2;
    longint t0 = next_period(first, env.cycle + 6 * PeriodCycles);
    bht_event ev = env.gen.full_event(urange(0, 8));
    int index = 128 * (link % 2) + ev.slots[link][0].module_id;
    done = 0;
    reserved[t0] = ev;
    env.wait_until(t0 - PeriodCycles / 2);
    env.table_flip(pair, index, CodeWidth'(1) << urange(0, CodeWidth - 1));
    touched[256*pair+index] = 1;
    while (!env.upset.write_back_pending(
        pair
    ) && env.cycle < t0 + 3 * PeriodCycles)
      @(env.cycle_done);
    env.wait_cycles(urange(0, 2));
    if (!env.upset.write_back_pending(pair)) return;
    case (field)
      "valid": flip("write_back_valid", pair, 0);
      "index": flip("write_back_index", pair);
      default: begin
        int bit_index = urange(0, CodeWidth - 1);
        env.upset.state_flip("write_back_code", pair, bit_index);
        env.model.writeback_flip(pair, CodeWidth'(1) << bit_index);
        sample ("write_back_code");
      end
    endcase
    done = env.upset.write_back_pending(pair);
  endtask

  // one field of an apb table access held until a free cycle
  task request_upset(string field, output bit done);
    bht_apb_item item = new();
    int pair = urange(0, NumPairs - 1);
    int index = urange(0, 255);
    int width = env.upset.reg_width("request", 0);
    word_t entry = expected_entry(pair, index);
    bit [15:0] addr = 16'(AddrLutBase + AddrLutPairStride * pair + 8 * index);
    done = 0;
    item.write = urange(0, 3) != 0;
    entry[5:0] = 6'($urandom);
    env.write(addr, entry[31:0]);
    env.wait_until(next_period(first, env.cycle) + Skew + urange(8, 14));
    item.addr  = addr + 4;
    item.wdata = entry[63:32];
    env.apb.post(item);
    while (!env.upset.request_held() && !item.done) @(env.cycle_done);
    env.wait_cycles(urange(1, 4));
    if (env.upset.request_held() && !item.done) begin
      case (field)
        "valid": flip("request", 0, width - 1);
        "write": flip("request", 0, width - 2);
        "pair":  flip("request", 0, urange(LutIndexWidth, width - 3));
        "index": flip("request", 0, urange(0, LutIndexWidth - 1));
        default: begin
          int bit_index = urange(0, CodeWidth - 1);
          env.upset.state_flip("request_code", 0, bit_index);
          env.model.request_flip(CodeWidth'(1) << bit_index);
          sample ("request_code");
        end
      endcase
      done = env.upset.request_held() && !item.done;
    end
    while (!item.done) @(env.cycle_done);
    if (item.write) written[256*pair+index] = entry;
    touched[256*pair+index] = 1;
  endtask

  task run();
    string write_back_fields[$] = '{"valid", "index", "code"};
    string request_fields[$] = '{"valid", "write", "pair", "index", "code"};
    env.watchdog_limit = 200000;
    env.bring_up();
    program_all_entries();
    first = env.lock_at(env.next_start()) + PeriodCycles;
    start_flipper();

    traffic();
    foreach (write_back_fields[f]) begin
      for (int n = 0, tries = 0; n < 3 && tries < 20; tries++) begin
        bit done;
        write_back_upset(write_back_fields[f], done);
        n += done;
        if (tries == 19)
          env.fail($sformatf("no pending write-back to upset (%s)", write_back_fields[f]));
      end
    end
    foreach (request_fields[f]) begin
      for (int n = 0, tries = 0; n < 3 && tries < 20; tries++) begin
        bit done;
        request_upset(request_fields[f], done);
        n += done;
        if (tries == 19)
          env.fail($sformatf("no held table access to upset (%s)", request_fields[f]));
      end
    end
    traffic_stop = 1;
    env.drain();
    check_tables();
    read_registers();
    read_upset_count("table_hold_upset");
  endtask
endclass

// state without copies: one bit at a time under traffic, the events within the bound of the state
// table let through, every later event exact
virtual class bht_upset_recovery_test extends bht_upset_test_base;
  string groups[$];
  int bounds[$];
  int count = 16;
  int spacing;
  int fault_rate;
  bit no_output;
  bit scrub;
  int extra_periods;
  longint first;
  longint asserts_from = -1;

  function new(bht_env env, string name);
    super.new(env, name);
  endfunction

  // the design's own assertions hold only without upsets, so they are off from the upset until the
  // last event it may change has left
  function longint quiet_until(longint upset, int bound);
    return upset + PeriodCycles * (bound + 1) + env.latency;
  endfunction

  task assertion_watch();
    fork
      forever begin
        @(env.cycle_done);
        if (asserts_from >= 0 && env.cycle >= asserts_from) begin
          $asserton;
          asserts_from = -1;
        end
      end
    join_none
  endtask

  // groups that the state table lists without copies but the design holds in three, upset in all
  // three so that the bound of the table is what is tested
  function bit whole_value(string group);
    foreach (all_groups[i]) if (all_groups[i] == group) return 1;
    return 0;
  endfunction

  task upset_state(string group, int unit, int bound, output longint upset);
    int width;
    int bit_index;
    if (whole_value(group)) width = env.upset.reg_width(group, unit);
    else width = env.upset.state_width(group);
    bit_index = urange(0, width - 1);
    if (!no_output) $assertoff;
    if (whole_value(group)) env.upset.reg_flip(group, unit, 3, bit_index);
    else env.upset.state_flip(group, unit, bit_index);
    upset = env.cycle + 1;
    if (!no_output) begin
      if (quiet_until(upset, bound) > asserts_from) asserts_from = quiet_until(upset, bound);
      env.tolerate(upset - env.latency, upset + PeriodCycles * bound);
    end
    sample (group);
    $display("%s: cycle %0d, %s unit %0d bit %0d flipped, bound %0d events", name, upset, group,
             unit, bit_index, bound);
  endtask

  function bht_event traffic_event();
    return urange(0, 3) == 0 ? busy_event() : env.gen.full_event(urange(0, 12));
  endfunction

  // room for the events in flight, the bound and four events with the assertions on before the
  // next upset
  function int spacing_for(int bound);
    return (env.latency + PeriodCycles - 1) / PeriodCycles + bound + 5;
  endfunction

  virtual task after_upset(string group, longint upset, int bound);
  endtask

  virtual task after_upsets();
  endtask

  virtual task finish_checks();
    read_registers();
  endtask

  task run();
    int periods;
    int worst = 0;
    foreach (bounds[i]) if (bounds[i] > worst) worst = bounds[i];
    if (spacing == 0) spacing = spacing_for(worst);
    periods = count * spacing + 4 + extra_periods;
    env.watchdog_limit = 60000 + PeriodCycles * periods;
    if (scrub) begin
      env.bring_up();
      program_all_entries();
      env.write(AddrScrub, 32'h1);
      first = env.lock_at(env.next_start()) + PeriodCycles;
    end else begin
      start(first);
    end
    assertion_watch();
    for (int i = 0; i < periods; i++) begin
      bht_fault faults[$];
      if (fault_rate > 0 && urange(0, fault_rate - 1) == 0) begin
        bht_fault fault = new(
            fault_e'(urange(1, 8)), urange(0, NumLinks - 1), urange(1, 17), urange(0, 14)
        );
        faults.push_back(fault);
      end
      env.send_faults(period_start(first, i), traffic_event(), faults);
    end
    for (int n = 0; n < count; n++) begin
      string group = groups[n%groups.size()];
      int bound = bounds[n%groups.size()];
      int unit_count;
      longint upset;
      if (whole_value(group)) unit_count = env.upset.group_units(group);
      else unit_count = env.upset.state_units(group);
      env.wait_until(period_start(first, 1 + spacing * n) + urange(0, PeriodCycles - 1));
      upset_state(group, urange(0, unit_count - 1), bound, upset);
      after_upset(group, upset, bound);
    end
    after_upsets();
    env.drain();
    finish_checks();
    $display("%s: %0d upsets, %0d frames checked, %0d frames let through", name, count,
             env.scoreboard.frames_checked, env.scoreboard.frames_tolerated);
  endtask
endclass

// elastic buffers, frame state and the aligner's read state of the links
class bht_upset_recover_link_test extends bht_upset_recovery_test;
  function new(bht_env env);
    super.new(env, "upset_recover_link");
    groups = '{"rx_state", "rx_data", "align_read"};
    bounds = '{2, 0, 2};
    count = 24;
    fault_rate = 6;
  endfunction
endclass

// the aligner's expected event ID and STATUS.EVENT_ID
class bht_upset_recover_event_id_test extends bht_upset_recovery_test;
  function new(bht_env env);
    super.new(env, "upset_recover_event_id");
    groups = '{"align_event_id", "status_id", "align_first"};
    bounds = '{1, 1, 1};
    count  = 18;
  endfunction

  // STATUS.EVENT_ID reads right once the next event's ID is in it
  task after_upset(string group, longint upset, int bound);
    bit [31:0] data;
    if (group != "status_id") return;
    env.wait_until(upset + PeriodCycles * bound + Skew + 42 + urange(0, 8));
    env.read(AddrStatus, data);
  endtask
endclass

// state used only while the timer is unlocked, and the scrub pointer
class bht_upset_recover_idle_test extends bht_upset_recovery_test;
  function new(bht_env env);
    super.new(env, "upset_recover_idle");
    groups = '{"lock_history", "scrub_pointer"};
    bounds = '{0, 0};
    count = 24;
    spacing = 2;
    no_output = 1;
    scrub = 1;
  endfunction

  task finish_checks();
    read_settings();
    read_counters();
  endtask
endclass

// sector intake FIFO entries and head registers
class bht_upset_recover_fifo_test extends bht_upset_recovery_test;
  function new(bht_env env);
    super.new(env, "upset_recover_fifo");
    groups = '{"fifo_data"};
    bounds = '{1};
    count  = 16;
  endfunction
endclass

// configuration and descriptor copies carried with each event
class bht_upset_recover_copies_test extends bht_upset_recovery_test;
  function new(bht_env env);
    super.new(env, "upset_recover_copies");
    groups = '{"copies"};
    bounds = '{0};
    count  = 16;
  endfunction
endclass

// stub stores, accumulator banks, peak lists, candidate buffers, merger buffers, frame CRC
class bht_upset_recover_data_test extends bht_upset_recovery_test;
  function new(bht_env env);
    super.new(env, "upset_recover_data");
    groups = '{"stub_store", "bins", "sector_lists", "tracks"};
    bounds = '{0, 0, 0, 0};
    count  = 24;
  endfunction
endclass

// per-event control: sequencers, accepted counts, truncation flags, scan row, context copies,
// egress frame step and parity
class bht_upset_recover_control_test extends bht_upset_recovery_test;
  function new(bht_env env);
    super.new(env, "upset_recover_control");
    groups = '{"sector_control", "control"};
    bounds = '{1, 1};
    count  = 24;
  endfunction
endclass

// counters read wrong until cleared, exact after the clear
class bht_upset_recover_counters_test extends bht_upset_recovery_test;
  function new(bht_env env);
    super.new(env, "upset_recover_counters");
    groups = '{"counters"};
    bounds = '{0};
    count = 12;
    spacing = 1;
    no_output = 1;
    extra_periods = 20;
  endfunction

  // the clear under traffic, then events counted from zero
  task after_upsets();
    env.wait_cycles(urange(1, 2 * PeriodCycles));
    env.write(AddrCtrl, 32'h4);
    $display("%s: counters cleared at cycle %0d", name, env.cycle);
  endtask

  task finish_checks();
    read_settings();
    read_counters();
  endtask
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
