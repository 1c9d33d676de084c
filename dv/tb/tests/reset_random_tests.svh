// cycle arithmetic mixes int and longint on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// Resets of random length, at a random moment or aimed at a table write, the gap between its two
// words, a table read or a write-back, while software, single-bit upsets, the scrubber and stub
// traffic use the block. Entries that a reset may leave holding either of two words are taken
// from the model in the cycle before the fall, and any entry whose table cycle could meet the
// fall counts among them.
class bht_reset_random_test extends bht_reset_table_test;
  localparam int Rounds = 16;

  typedef enum int {
    AimRandom,
    AimTableWrite,
    AimBetweenWords,
    AimTableRead,
    AimWriteback
  } aim_e;

  // software, upsets and the reset planner of a round
  bit active_phase;
  bit stop_software;
  longint reset_at;
  longint first_out;
  string round_what;
  bht_apb_item software_item;

  // a table write of the software that a reset may have cut short
  bit write_open;
  int write_pair;
  int write_index;
  word_t write_entry;

  // entries with a single-bit upset, for the software to read
  int flipped_pair[$];
  int flipped_index[$];
  int flips;

  // events of the locked phase with their period starts
  bht_event sent[$];
  longint sent_t0[$];

  // entries that the reset may leave as they were or holding the new word, one row a candidate
  int risk_pair[$];
  int risk_index[$];
  bit [CodeWidth-1:0] risk_old[$];
  bit [CodeWidth-1:0] risk_new[$];
  string risk_kind[$];

  function new(bht_env env);
    super.new(env, "reset_random");
  endfunction

  static function bit is_table(bit [15:0] addr);
    return addr >= AddrLutBase && addr < AddrLutBase + NumPairs * AddrLutPairStride;
  endfunction

  static function bit takes_table_cycle(bht_apb_item item);
    return is_table(item.addr) && (!item.write || (item.addr[2] && item.strb == 4'hF));
  endfunction

  // the master is in the setup phase of a table access of this kind, so its first access cycle is
  // the next one
  function bit table_setup(bit write, int high = -1);
    bht_apb_item item = env.apb.current;
    if (env.apb.state != bht_apb_master::ApbSetup || item == null) return 0;
    if (item.write != write || !is_table(item.addr)) return 0;
    if (high >= 0 && item.addr[2] != high) return 0;
    return !write || item.strb == 4'hF;
  endfunction

  // traffic

  // a lock cluster, then a full or physics event every period until stop_traffic
  task begin_traffic();
    bit [31:0] data;
    bit locked_seen = 0;
    lock_point = env.lock_at(env.next_start());
    traffic_generation++;
    fork
      begin
        int generation = traffic_generation;
        longint base = lock_point;
        for (int k = 1; generation == traffic_generation; k++) begin
          longint t0 = base + PeriodCycles * k;
          bht_event ev;
          env.wait_until(t0 - 3 * PeriodCycles);
          if (generation != traffic_generation) break;
          if ($urandom % 4 == 0) ev = env.gen.physics_event(urange(2, 6), 0, 0, urange(0, 60));
          else ev = env.gen.full_event(urange(0, 8));
          env.send(t0, ev);
          sent.push_back(ev);
          sent_t0.push_back(t0);
        end
      end
    join_none

    // software polls STATUS for the lock, decided 2D cycles after the cluster
    env.wait_until(lock_point + 2 * Skew - 4);
    for (int n = 0; n < 20 && !locked_seen; n++) begin
      env.read(AddrStatus, data);
      locked_seen = data[0];
    end
    if (!locked_seen)
      env.fail($sformatf("%s: STATUS.LOCKED still clear after the cluster at %0d", round_what,
                         lock_point));
    if (!env.model.locked || (env.model.next_t0 - lock_point) % PeriodCycles != 0)
      env.fail($sformatf("%s: the timer did not lock to the cluster at %0d", round_what, lock_point
               ));
    traffic_locked = 1;
    expect_register(AddrLockCount, 1, {round_what, ", locks since the reset"});
  endtask

  // every event whose trailer left before the reset has left whole
  function void check_outputs(longint r);
    foreach (sent[i]) begin
      if (sent_t0[i] + env.latency + 1 < r && output_of(sent[i].id) == null)
        env.fail($sformatf("%s: no output for event %0d of the period start at %0d", round_what,
                           sent[i].id, sent_t0[i]));
    end
  endfunction

  // software

  task issue(bht_apb_item item);
    item.gap = $urandom % 3 == 0 ? urange(1, 12) : 0;
    software_item = item;
    env.apb_do(item);
  endtask

  task software_table_write();
    int pair = urange(0, NumPairs - 1);
    bit used = $urandom % 2;
    int index = used ? used_index(pair) : unused_index(pair);
    bht_module m = env.detector.by_entry[pair][index];
    bht_apb_item low, high;
    word_t entry;

    // a module in use keeps its entry or changes its bend scale a little
    if (m != null) entry = $urandom % 2 ? m.entry() : m.entry() ^ word_t'(urange(1, 3));
    else entry = {$urandom, $urandom};
    write_open  = 1;
    write_pair  = pair;
    write_index = index;
    write_entry = entry;
    low = item_of(1, table_addr(pair, index, 0), entry[31:0]);
    issue(low);
    if (stop_software) return;
    high = item_of(1, table_addr(pair, index, 1), entry[63:32]);
    issue(high);
    write_open = high.dropped || (reset_at != 0 && high.done_cycle >= reset_at);
  endtask

  task software_table_read();
    int pair = urange(0, NumPairs - 1);
    int index = urange(0, 255);
    if (flipped_pair.size() > 0 && $urandom % 2) begin
      int k = urange(0, flipped_pair.size() - 1);
      pair  = flipped_pair[k];
      index = flipped_index[k];
    end
    issue(item_of(0, table_addr(pair, index, 1'($urandom))));
  endtask

  // vertex weights at random, and the vertex window beside the detector's q/pt gain
  task software_stage();
    int word = urange(7, NumStageWords - 1);
    bit [31:0] value = $urandom;
    if (word == 7) value = {8'd0, 8'(urange(0, 20)), env.detector.cfg.word(7)[15:0]};
    issue(item_of(1, 16'(AddrStageBase + 4 * word), value));
  endtask

  function bit [15:0] register_address();
    case (urange(0, 6))
      0: return AddrStatus;
      1: return AddrScrub;
      2: return AddrTableError;
      3: return 16'(AddrStageBase + 4 * urange(0, NumStageWords - 1));
      4: return 16'(AddrActiveBase + 4 * urange(0, NumStageWords - 1));
      5: return 16'(AddrLinkCountBase + 32 * urange(0, NumLinks - 1) + 4 * urange(0, 4));
      default: return 16'(AddrTruncCountBase + 4 * urange(0, 27));
    endcase
  endfunction

  task software();
    while (!stop_software) begin
      int roll = urange(0, 99);
      if (roll < 35) software_table_write();
      else if (roll < 55) software_table_read();
      else if (roll < 68) software_stage();
      else if (roll < 74) issue(item_of(1, AddrCtrl, 32'h1));
      else if (roll < 76) issue(item_of(1, AddrCtrl, 32'h4));
      else if (roll < 80) issue(item_of(1, AddrScrub, {31'b0, 1'($urandom)}));
      else issue(item_of(0, register_address()));
    end
  endtask

  // upsets

  function void note_flip(int pair, int index);
    flipped_pair.push_back(pair);
    flipped_index.push_back(index);
    if (flipped_pair.size() > 16) begin
      void'(flipped_pair.pop_front());
      void'(flipped_index.pop_front());
    end
    flips++;
  endfunction

  // one bit of an entry that the next event looks up, between two events' lookups
  task flip_in_event();
    longint t0 = lock_point + PeriodCycles;
    int e = -1;
    while (flip_cycle(t0) <= env.cycle + 1) t0 += PeriodCycles;
    foreach (sent_t0[i]) if (sent_t0[i] == t0) e = i;
    if (e < 0) return;
    env.wait_until(flip_cycle(t0));
    if (!traffic_locked || !active_phase || reset_at != 0) return;
    for (int tries = 0; tries < 20; tries++) begin
      int link = urange(0, NumLinks - 1);
      int slot = urange(0, StubsPerFrame - 1);
      bht_stub stub = sent[e].slots[link][slot];
      int index;
      if (stub == null) continue;
      index = entry_index(link, stub.module_id);
      if (!can_flip(link / 2, index)) continue;
      env.table_flip(link / 2, index, random_mask(1, $urandom % 4 == 0));
      note_flip(link / 2, index);
      return;
    end
  endtask

  // one bit of an entry ahead of the scrub pointer, or anywhere when the scrubber is off
  task flip_unlocked();
    for (int tries = 0; tries < 20; tries++) begin
      int pair = urange(0, NumPairs - 1);
      int index = urange(0, 255);
      if (env.model.scrub_reg)
        index = (env.model.table_state.scrub_pointer[pair] + urange(8, 150)) % 256;
      if (!can_flip(pair, index)) continue;
      env.table_flip(pair, index, random_mask(1, $urandom % 4 == 0));
      note_flip(pair, index);
      return;
    end
  endtask

  task upsets();
    while (active_phase) begin
      env.wait_cycles(urange(20, 120));
      if (!active_phase || reset_at != 0) break;
      if (traffic_locked) flip_in_event();
      else flip_unlocked();
    end
  endtask

  // reset

  function void add_risk(int pair, int index, bit [CodeWidth-1:0] new_word, string kind);
    risk_pair.push_back(pair);
    risk_index.push_back(index);
    risk_old.push_back(env.model.table_state.stored[pair][index]);
    risk_new.push_back(new_word);
    risk_kind.push_back(kind);
  endfunction

  // at the end of the cycle before the fall: the pending write-backs, the held table write that has
  // not taken its table cycle, and a high-word write whose first access cycle is the cycle of the
  // fall and finds a low word held
  function void take_risks();
    bht_model_table t = env.model.table_state;
    bht_apb_item item = env.apb.current;
    risk_pair.delete();
    risk_index.delete();
    risk_old.delete();
    risk_new.delete();
    risk_kind.delete();
    for (int p = 0; p < NumPairs; p++) if (t.wb_valid[p]) add_risk(p, t.wb_index[p], t.wb_code[p], "write-back");
    if (t.apb_active && t.apb_write && t.apb_cycle < 0 && t.apb_first >= 0)
      add_risk(t.apb_pair, t.apb_index, t.apb_code, "table write");
    if (table_setup(1, 1) && env.model.holding_full) begin
      int index = int'(item.addr - AddrLutBase) / 8;
      add_risk(index / 256, index % 256, code_of({item.wdata, env.model.holding}),
               "table write starting");
    end
  endfunction

  // each entry at risk holds its old word or one of its new ones, which the model takes
  task settle_risks();
    bit seen_entry[int];
    foreach (risk_pair[i]) begin
      int key = 256 * risk_pair[i] + risk_index[i];
      logic [CodeWidth-1:0] word;
      string outcome = "";
      if (seen_entry.exists(key)) continue;
      seen_entry[key] = 1;
      env.table_peek(risk_pair[i], risk_index[i], word);
      if (word === risk_old[i]) outcome = {risk_kind[i], " not done"};
      foreach (risk_pair[j]) begin
        if (256 * risk_pair[j] + risk_index[j] == key && word === risk_new[j])
          outcome = {risk_kind[j], " done"};
      end
      if (outcome == "")
        env.fail($sformatf(
                 "%s: pair %0d entry %0d holds %h after the reset, neither its old word %h nor a new one (%s %h)",
                 round_what,
                 risk_pair[i],
                 risk_index[i],
                 word,
                 risk_old[i],
                 risk_kind[i],
                 risk_new[i]
                 ));
      else tally(outcome);
      env.model.table_settle(risk_pair[i], risk_index[i], word);
    end
  endtask

  function longint writeback_moment(longint c);
    bht_model_table t = env.model.table_state;
    foreach (t.decoding[i]) begin
      if (t.decoding[i].outcome == BhtModelEccSingle && !t.wb_valid[t.decoding[i].pair])
        return c + urange(1, 2);
    end
    for (int p = 0; p < NumPairs; p++) begin
      if (t.wb_valid[p]) begin
        longint w = t.wb_ready[p] > c + 1 ? t.wb_ready[p] : c + 1;
        while (!table_free(w)) w++;
        case (urange(0, 2))
          0: return c + 1;
          1: return w;
          default: return w + 1;
        endcase
      end
    end
    return 0;
  endfunction

  // the fall, at a random cycle after arm or at the first moment that meets the aim
  task planner(aim_e aim, longint arm, int n, bit locked, bit scrub);
    longint r = 0;
    longint deadline = arm + 2500;
    longint a, f, cut;
    int step, length;
    bit was_locked, hold;
    string mode = "unlocked";
    if (locked) mode = "locked";
    env.wait_until(arm);
    while (r == 0) begin
      longint c = env.cycle;
      case (aim)
        AimRandom: r = c + urange(1, 200);
        AimTableWrite:
        if (table_setup(1, 1)) begin
          a = c + 1;
          f = free_after(a);
          case (urange(0, 4))
            0: r = a;
            1: r = f;
            2: r = f + 1;
            3: r = f + 2;
            default: r = urange(a, f + 2);
          endcase
        end
        AimBetweenWords: if (table_setup(1, 0)) r = c + 1 + urange(0, 4);
        AimTableRead:
        if (table_setup(0)) begin
          a = c + 1;
          f = free_after(a);
          case (urange(0, 3))
            0: r = a;
            1: r = f;
            2: r = urange(f + 1, f + 3);
            default: r = urange(a, f + 3);
          endcase
        end
        default: r = writeback_moment(c);
      endcase
      if (r == 0 && c >= deadline) begin
        r = c + 2;
        tally($sformatf("%s missed", aim.name()));
      end
      if (r == 0) env.wait_cycles(1);
    end

    step = draw_step();
    if (r == env.cycle + 1 && step < 5) step = urange(5, 9);
    length = urange(1, 8);
    hold = $urandom % 3 != 0;
    env.apb_drop_in_reset = !hold;
    env.schedule_reset_step(r, r + length, step);
    reset_at = r;
    first_out = r + length + 2;
    round_what = $sformatf(
        "round %0d (%s, %s, scrub %0d, reset at %0d step %0d for %0d, master %s)",
        n,
        aim.name(),
        mode,
        scrub,
        r,
        step,
        length,
        hold ? "holds" : "drops"
    );
    $display("reset_random: %s", round_what);
    tally(aim.name());

    env.wait_until(r - 1);
    take_risks();
    env.wait_until(r);
    stop_software = 1;
    active_phase = 0;
    check_outputs(r);

    // links stop sending before the earliest lock point after the reset, so that the leftover
    // words of the cut frames cannot lock the timer
    was_locked = traffic_locked;
    cut = urange(r, first_out + Skew - 3);
    if (was_locked && cut < first_out) begin
      env.wait_until(cut);
      stop_traffic();
    end
    env.wait_until(first_out);
    settle_risks();
    check_all_entries({round_what, ", first cycle out of reset"});
    if (was_locked && cut >= first_out) begin
      env.wait_until(cut);
      stop_traffic();
    end
  endtask

  // checks after the reset

  // every register at its reset value, apart from what an access held over the reset wrote
  task check_reset_registers(bht_apb_item held, output bit scrub_on);
    bit [31:0] stage[NumStageWords];
    bit [31:0] active[NumStageWords];
    bit table_counts_known = 1;
    for (int i = 0; i < NumStageWords; i++) begin
      stage[i]  = bht_model::stage_reset(i);
      active[i] = stage[i];
    end
    scrub_on = 0;
    if (held != null && held.write) begin
      if (held.addr >= AddrStageBase && held.addr < AddrStageBase + 4 * NumStageWords) begin
        int word = int'(held.addr - AddrStageBase) / 4;
        stage[word] = held.wdata & bht_model::stage_mask(word);
      end
      if (held.addr == AddrScrub) scrub_on = held.wdata[0];
      if (held.addr == AddrCtrl && held.wdata[0]) active = stage;
    end
    if (held != null && !held.write && is_table(held.addr)) table_counts_known = 0;
    if (scrub_on) table_counts_known = 0;

    env.read_check(AddrId, SpecIdValue, {round_what, ", ID"});
    env.read_check(AddrBuild, {16'(env.latency), 8'(Skew), 6'd0, env.vertex_en, env.estimator_en},
                   {round_what, ", BUILD"});
    env.read_check(AddrStatus, 0, {round_what, ", STATUS"});
    env.read_check(AddrScrub, scrub_on, {round_what, ", SCRUB"});
    env.read_check(AddrTableError, 0, {round_what, ", TABLE_ERROR"});
    for (int i = 0; i < NumStageWords; i++) begin
      env.read_check(16'(AddrStageBase + 4 * i), stage[i], $sformatf("%s, staging word %0d",
                                                                     round_what, i));
      env.read_check(16'(AddrActiveBase + 4 * i), active[i], $sformatf("%s, active word %0d",
                                                                       round_what, i));
    end
    for (int link = 0; link < NumLinks; link++) begin
      for (int k = 0; k < 5; k++)
        env.read_check(16'(AddrLinkCountBase + 32 * link + 4 * k), 0, $sformatf(
                       "%s, link %0d error counter %0d", round_what, link, k));
    end
    for (bit [15:0] addr = AddrTruncCountBase; addr < AddrCorrectionCount; addr += 4)
      env.read_check(addr, 0, $sformatf("%s, counter %h", round_what, addr));
    for (bit [15:0] addr = AddrCorrectionCount; addr < AddrUpsetCount; addr += 4) begin
      if (table_counts_known) env.read_check(addr, 0, $sformatf("%s, counter %h", round_what, addr));
      else expect_register(addr, -1, $sformatf("%s, counter %h", round_what, addr));
    end
    env.read_check(AddrUpsetCount, 0, {round_what, ", corrected upsets"});
  endtask

  task after_reset();
    bht_apb_item held = null;
    bit scrub_on;
    bit [31:0] data;
    bit seen_entry[int];

    // an access pending when the reset ends completes in the first cycle out of reset, a table
    // access takes that cycle as its first access cycle
    if (software_item != null && software_item.dropped) tally("access dropped in the reset");
    else if (software_item != null && software_item.done_cycle >= reset_at) begin
      held = software_item;
      tally("access held over the reset");
      if (!takes_table_cycle(held) && held.start_cycle < first_out && held.done_cycle != first_out)
        env.fail($sformatf("%s: %s %h pending over the reset completed at %0d, expected %0d",
                           round_what, held.write ? "write" : "read", held.addr, held.done_cycle,
                           first_out));
    end
    env.apb_drop_in_reset = 0;
    check_reset_registers(held, scrub_on);

    // quiet tables, then every entry against the model
    if (scrub_on) env.scrub_enable(0);
    env.wait_cycles(8);
    check_all_entries({round_what, ", after the register checks"});

    // software writes again the entry that it was writing, and reads the entries at risk
    if (write_open) begin
      env.write_entry(write_pair, write_index, write_entry);
      env.wait_cycles(3);
      expect_word(write_pair, write_index, code_of(write_entry), {round_what,
                                                                   ", entry written again"});
      write_open = 0;
      tally("table write repeated");
    end
    foreach (risk_pair[i]) begin
      int key = 256 * risk_pair[i] + risk_index[i];
      if (seen_entry.exists(key)) continue;
      seen_entry[key] = 1;
      env.read(table_addr(risk_pair[i], risk_index[i], 0), data);
      env.read(table_addr(risk_pair[i], risk_index[i], 1), data);
    end
  endtask

  task round(int n);
    aim_e aim = aim_e'(urange(0, 4));
    bit locked = $urandom % 3 != 0;
    bit scrub = $urandom % 2;
    longint arm;
    if (aim == AimWriteback && !locked) scrub = 1;
    round_what = $sformatf("round %0d setup", n);
    reset_at = 0;
    stop_software = 0;
    active_phase = 1;
    software_item = null;
    sent.delete();
    sent_t0.delete();

    // configuration that the reset returned to its reset values
    env.commit(env.detector.cfg);
    if (scrub) env.scrub_enable(1);
    if (locked) begin
      begin_traffic();
      arm = env.cycle + urange(2, 16) * PeriodCycles + urange(0, PeriodCycles - 1);
    end else arm = env.cycle + urange(10, 400);

    fork
      software();
      upsets();
      planner(aim, arm, n, locked, scrub);
    join
    after_reset();
  endtask

  task run();
    start_reset_test();
    env.watchdog_limit = 2000000;
    for (int n = 0; n < Rounds; n++) round(n);
    final_traffic("reset_random");
    $display("reset_random: %0d resets, %0d single-bit upsets, %0d accesses dropped by the master%s",
             Rounds, flips, env.apb_dropped, tallies());
  endtask
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on DECLFILENAME
// verilator lint_on UNUSEDSIGNAL
