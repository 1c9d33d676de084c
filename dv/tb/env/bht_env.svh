class bht_env;
  virtual bht_tb_if vif;
  virtual bht_upset_if upset;
  bit estimator_en;
  bit vertex_en;
  bht_model model;
  bht_scoreboard scoreboard;
  bht_out_monitor monitor;
  bht_link_phy phy;
  bht_apb_master apb;
  bht_detector detector;
  bht_event_gen gen;
  bht_config active;
  bht_coverage coverage;

  longint cycle;
  event cycle_done;
  longint watchdog_limit = 400000;
  int latency;
  int errors;
  string error_log[$];
  bit loopback;

  // reset intervals, rst_ni low from the first cycle to before the second
  longint reset_from[$];
  longint reset_to[$];
  bit reset_now;
  bit reset_before;
  longint reset_release_cycle = -100;

  // Time steps after the rising edge at which rst_ni falls in the first cycle of a reset, by that
  // cycle. The clock has ten steps a cycle, the inputs change at step 5 and the outputs are
  // sampled at step 9. A fall at step 9 comes after that sample, so the edge sees the outputs
  // already cleared.
  int reset_fall_step[longint];
  int fall_step_now;

  // the master leaves its transfer in the second cycle of a reset instead of holding it
  bit apb_drop_in_reset;
  int apb_dropped;

  // own latency check
  longint t0_of_id[int];
  int checked_events;
  int first_latency;
  bit [15:0] first_latency_id;
  int latency_min = 1 << 30;
  int latency_max;
  int monitor_seen;

  function new(virtual bht_tb_if vif, bit estimator_en, bit vertex_en);
    int option;
    this.vif = vif;
    this.estimator_en = estimator_en;
    this.vertex_en = vertex_en;
    loopback = $test$plusargs("LOOPBACK");

    // a loopback run can model another build, because the design's words are not used
    if (loopback && $value$plusargs("MODEL_ESTIMATOR=%d", option)) this.estimator_en = option != 0;
    if (loopback && $value$plusargs("MODEL_VERTEX=%d", option)) this.vertex_en = option != 0;
    if (this.estimator_en != estimator_en || this.vertex_en != vertex_en)
      $display("loopback: model of the build with estimator %0d, vertex %0d", this.estimator_en,
               this.vertex_en);
    model = new(this.estimator_en, this.vertex_en);
    scoreboard = new(model);
    monitor = new();
    phy = new();
    apb = new();
    detector = new();
    gen = new(detector);
    active = new();
    coverage = new(model, this.estimator_en, this.vertex_en);
    latency = model.latency();
    if (latency > MaxLatency)
      fail($sformatf("the model's latency of %0d cycles exceeds the limit of %0d", latency,
                     MaxLatency));
    reset_from.push_back(1);
    reset_to.push_back(5);
  endfunction

  function void fail(string message);
    errors++;
    if (error_log.size() < 40) error_log.push_back(message);
    if (errors <= 10) $display("error: cycle %0d: %s", cycle, message);
  endfunction

  task run();
    fork
      clock_loop();
    join_none
  endtask

  function bit reset_low(longint c);
    foreach (reset_from[i]) if (c >= reset_from[i] && c < reset_to[i]) return 1;
    return 0;
  endfunction

  function int fall_step(longint c);
    if (!reset_low(c) || reset_low(c - 1) || !reset_fall_step.exists(c)) return 5;
    return reset_fall_step[c];
  endfunction

  // verilator lint_off ZERODLY
  task fall_after(int delay);
    fork
      begin
        #(delay);
        vif.rst_ni <= 1'b0;
      end
    join_none
  endtask
  // verilator lint_on ZERODLY

  function void drop_transfer();
    bht_apb_item item = apb.drop();
    if (item == null) return;
    item.dropped = 1;
    item.done = 1;
    apb_dropped++;
    if (item.begun) model.apb_drop();
  endfunction

  task clock_loop();
    bit [NumLinks-1:0] rx_valid, rx_ctrl;
    word_t rx_data[NumLinks];
    bit [NumOutLinks-1:0] tx_valid, tx_ctrl;
    word_t tx_data[NumOutLinks];
    bht_apb_item item;
    bit pready;
    bit data_seen;
    forever begin
      @(negedge vif.clk);
      cycle++;

      // inputs of the cycle
      reset_before = reset_now;
      reset_now = reset_low(cycle);
      fall_step_now = fall_step(cycle);
      vif.rst_ni <= !reset_now || fall_step_now > 5;
      if (fall_step_now > 5 && fall_step_now < 9) fall_after(fall_step_now - 5);
      if (!reset_now && fall_step(cycle + 1) < 5) fall_after(fall_step(cycle + 1) + 5);
      phy.drive(cycle, rx_valid, rx_ctrl, rx_data);
      vif.rx_valid <= rx_valid;
      vif.rx_ctrl  <= rx_ctrl;
      for (int l = 0; l < NumLinks; l++) vif.rx_data[l] <= rx_data[l];
      if (apb_drop_in_reset && reset_now && reset_before) drop_transfer();
      apb.step(cycle);
      if (apb.state == bht_apb_master::ApbAccess && !apb.current.begun) begin
        apb.current.begun = 1;
        apb.current.first_access = cycle;
        model.apb_begin(cycle, apb.current.write, apb.current.addr, apb.current.wdata,
                        apb.current.strb);
      end
      vif.psel <= apb.psel;
      vif.penable <= apb.penable;
      vif.pwrite <= apb.pwrite;
      vif.paddr <= apb.paddr;
      vif.pwdata <= apb.pwdata;
      vif.pstrb <= apb.pstrb;
      vif.pprot <= apb.pprot;

      #4;

      // outputs of the cycle
      if ($isunknown(vif.tx_valid) || $isunknown(vif.tx_ctrl) || $isunknown(vif.tx_data))
        fail("unknown value on an output link");
      if ($isunknown(
              vif.pready
          ) || (vif.psel && vif.penable && vif.pready && ($isunknown(
              vif.prdata
          ) || $isunknown(
              vif.pslverr
          ))))
        fail("unknown value on the apb response");
      tx_valid = vif.tx_valid;
      tx_ctrl  = vif.tx_ctrl;
      for (int l = 0; l < NumOutLinks; l++) tx_data[l] = vif.tx_data[l];
      pready = vif.pready;
      if (fall_step_now == 9) begin
        vif.rst_ni <= 1'b0;
        tx_valid = '0;
        tx_ctrl  = '0;
        foreach (tx_data[l]) tx_data[l] = '0;
        pready = 1'b0;
      end

      if (reset_now && !reset_before) begin
        coverage.reset_assert(cycle);
        model.reset_assert(cycle);
        monitor.reset_links();
      end
      if (!reset_now && reset_before) begin
        coverage.reset_release(cycle);
        model.reset_release(cycle);
        reset_release_cycle = cycle;
      end
      if (reset_now || cycle < reset_release_cycle + 2) begin
        data_seen = 1'b0;
        foreach (tx_data[l]) data_seen |= tx_data[l] != '0;
        if (!loopback && (tx_valid != 0 || tx_ctrl != 0 || data_seen))
          fail("output link active in reset");
        if (!loopback && pready) fail("PREADY high in reset");
      end

      for (int l = 0; l < NumLinks; l++)
      if (rx_valid[l]) model.link_word(l, cycle, rx_ctrl[l], rx_data[l]);

      item = apb.sample(cycle, pready, vif.prdata, vif.pslverr);
      if (item != null) apb_complete(item);

      model.end_cycle(cycle);
      coverage.end_cycle(cycle, reset_release_cycle, rx_valid, rx_ctrl, rx_data, tx_valid);
      scoreboard.collect(cycle);
      if (loopback) scoreboard.expected(cycle, tx_valid, tx_ctrl, tx_data);
      scoreboard.compare(cycle, tx_valid, tx_ctrl, tx_data);
      monitor.sample(cycle, tx_valid, tx_ctrl, tx_data);
      while (monitor_seen < monitor.events.size()) begin
        check_latency(monitor.events[monitor_seen]);
        monitor_seen++;
      end

      if (cycle > watchdog_limit) begin
        report_errors();
        $fatal(1, "watchdog: test still running at cycle %0d", cycle);
      end
      ->cycle_done;
    end
  endtask

  function void apb_complete(bht_apb_item item);
    bit [31:0] rdata;
    bit slverr;
    bit exact;
    coverage.apb(item, cycle, reset_release_cycle);
    model.apb_access(cycle, item.write, item.addr, item.wdata, item.strb, rdata, slverr, exact);
    item.predicted = 1;
    item.expected_rdata = rdata;
    item.expected_slverr = slverr;
    item.exact = exact;
    item.slverr_known = model.slverr_known;
    item.table_access = model.table_access;
    item.table_cycle = model.table_cycle;
    if (loopback) begin
      item.rdata  = rdata;
      item.slverr = slverr;
    end

    // a table write completes one cycle after its table cycle, a read three
    if (model.table_access && item.done_cycle != model.table_done)
      fail($sformatf(
           "apb table %s %h from access cycle %0d completed at cycle %0d, specified %0d (table cycle %0d)",
           item.write ? "write" : "read",
           item.addr,
           item.first_access,
           item.done_cycle,
           model.table_done,
           model.table_cycle
           ));

    // a refused high-word write completes in its first access cycle, which is the first cycle
    // out of reset for a write held over a reset
    if (model.write_refused && item.done_cycle != (item.first_access > reset_release_cycle + 2 ?
                                                   item.first_access : reset_release_cycle + 2))
      fail($sformatf(
           "apb high-word write %h refused for an empty holding register, from access cycle %0d completed at cycle %0d, specified in its first access cycle",
           item.addr,
           item.first_access,
           item.done_cycle
           ));
    if (exact && (slverr != item.slverr || (!item.write && rdata != item.rdata &&
                                             !(model.read_alternative_valid &&
                                               model.read_alternative == item.rdata))))
      fail($sformatf(
           "apb %s %h: seen %h slverr %0d, model %h%s slverr %0d",
           item.write ? "write" : "read",
           item.addr,
           item.rdata,
           item.slverr,
           rdata,
           model.read_alternative_valid ? $sformatf(" or %h", model.read_alternative) : "",
           slverr
           ));
    item.done = 1;
  endfunction

  // the monitor keeps only whole frames that start together on the four links, so the last
  // word of an event is the trailer 33 cycles after the header
  function void check_latency(bht_out_event ev);
    int value;
    longint trailer = ev.start_cycle + OutFrameWords - 1;
    if (ev.tolerated || !t0_of_id.exists(int'(ev.id))) return;
    value = int'(trailer - t0_of_id[int'(ev.id)]);
    checked_events++;
    if (value < latency_min) latency_min = value;
    if (value > latency_max) latency_max = value;
    if (checked_events == 1) begin
      first_latency = value;
      first_latency_id = ev.id;
    end

    if (value != latency)
      fail($sformatf(
           "latency mismatch: event %0d trailer at cycle %0d, %0d cycles after its period start, specified %0d",
           ev.id,
           trailer,
           value,
           latency
           ));
    if (value != first_latency)
      fail($sformatf(
           "latency not constant: event %0d took %0d cycles, event %0d took %0d",
           ev.id,
           value,
           first_latency_id,
           first_latency
           ));
    if (value > MaxLatency)
      fail($sformatf(
           "latency over the limit: event %0d took %0d cycles, limit %0d", ev.id, value, MaxLatency
           ));
  endfunction

  task wait_cycles(int n);
    repeat (n) @(cycle_done);
  endtask

  task wait_until(longint c);
    while (cycle < c) @(cycle_done);
  endtask

  // apb helpers
  task apb_do(bht_apb_item item);
    apb.post(item);
    while (!item.done) @(cycle_done);
  endtask

  task write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, int gap = 0,
             bit expect_error = 0);
    bht_apb_item item = new();
    item.write = 1;
    item.addr  = addr;
    item.wdata = data;
    item.strb  = strb;
    item.prot  = 3'($urandom);
    item.gap   = gap;
    apb_do(item);
    if (item.slverr_known && item.slverr != expect_error)
      fail($sformatf("apb write %h: PSLVERR %0d, expected %0d", addr, item.slverr, expect_error));
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, input int gap = 0, input bit expect_error = 0);
    bht_apb_item item = new();
    item.write = 0;
    item.addr  = addr;
    item.prot  = 3'($urandom);
    item.gap   = gap;
    apb_do(item);
    data = item.rdata;
    if (item.slverr_known && item.slverr != expect_error)
      fail($sformatf("apb read %h: PSLVERR %0d, expected %0d", addr, item.slverr, expect_error));
  endtask

  task read_check(bit [15:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    read(addr, data);
    if (data != expected)
      fail($sformatf("%s (%h) reads %h, expected %h", what, addr, data, expected));
  endtask

  // posted writes, back to back or spaced at random
  function void post_write(bit [15:0] addr, bit [31:0] data, int gap = 0);
    bht_apb_item item = new();
    item.write = 1;
    item.addr  = addr;
    item.wdata = data;
    item.gap   = gap;
    item.prot  = 3'($urandom);
    apb.post(item);
  endfunction

  task apb_drain();
    while (apb.requests.size() > 0 || apb.state != bht_apb_master::ApbIdle) @(cycle_done);
  endtask

  // configuration
  task write_staging(bht_config c);
    for (int i = 0; i < NumStageWords; i++)
      post_write(16'(AddrStageBase + 4 * i), c.word(i), $urandom % 2);
    apb_drain();
  endtask

  task commit(bht_config c);
    write_staging(c);
    write(AddrCtrl, 32'h1);
    active = c.copy();
  endtask

  // entries of every module, the rest are never addressed by a stub
  task program_table();
    foreach (detector.modules[i]) begin
      bht_module m = detector.modules[i];
      word_t entry = m.entry();
      bit [15:0] addr = 16'(AddrLutBase + AddrLutPairStride * (m.link / 2) + 8 * (128 * (m.link % 2) + m.local_id));
      post_write(addr, entry[31:0]);
      post_write(addr + 4, entry[63:32]);
    end
    apb_drain();
  endtask

  task write_entry(int pair, int index, word_t entry);
    bit [15:0] addr = 16'(AddrLutBase + AddrLutPairStride * pair + 8 * index);
    write(addr, entry[31:0]);
    write(addr + 4, entry[63:32]);
  endtask

  // upset protection

  // every entry of every pair, the detector's modules and random words elsewhere, so that the
  // model knows every stored word that a scrubber reads
  task program_all_tables();
    for (int pair = 0; pair < NumPairs; pair++) begin
      for (int index = 0; index < 256; index++) begin
        word_t entry = {$urandom, $urandom};
        bit [15:0] addr = 16'(AddrLutBase + AddrLutPairStride * pair + 8 * index);
        if (detector.by_entry[pair][index] != null) entry = detector.by_entry[pair][index].entry();
        post_write(addr, entry[31:0]);
        post_write(addr + 4, entry[63:32]);
      end
    end
    apb_drain();
  endtask

  task scrub_enable(bit enable);
    write(AddrScrub, {31'b0, enable});
  endtask

  // bits inverted in the stored word of a table entry, in the RAM model and in the model, which
  // applies them after this cycle's table access
  task table_flip(int pair, int index, logic [71:0] mask);
    if (upset == null) $fatal(1, "the testbench gives the environment no upset interface");
    upset.table_flip(pair, index, mask);
    model.table_flip(cycle, pair, index, mask);
    coverage.table_flip(mask);
  endtask

  task table_peek(int pair, int index, output logic [71:0] word);
    if (upset == null) $fatal(1, "the testbench gives the environment no upset interface");
    upset.table_peek(pair, index, word);
  endtask

  // frames of the events whose period start lies in the window are not compared, and words in
  // their frame slots are neither missing nor extra
  function void tolerate(longint first_cycle, longint last_cycle);
    longint from = first_cycle + latency - (OutFrameWords - 1);
    longint to = last_cycle + latency + PeriodCycles - OutFrameWords;
    scoreboard.tolerate(first_cycle, last_cycle, from, to);
    monitor.tolerate(from, to);
    model.tolerate(first_cycle, last_cycle);
  endfunction

  // bits inverted in the code word of the held apb table write, or of a pair's pending
  // write-back while one is pending
  function void note_request_flip(bit [71:0] mask);
    model.request_flip(mask);
  endfunction

  function void note_writeback_flip(int pair, bit [71:0] mask);
    model.writeback_flip(pair, mask);
  endfunction

  // one copy of a protected register was upset in this cycle
  function void note_upset(longint upset_cycle);
    model.note_upset(upset_cycle);
  endfunction

  // reset for a number of cycles, starting in the next cycle
  task reset(int cycles = 4);
    reset_from.push_back(cycle + 1);
    reset_to.push_back(cycle + 1 + cycles);
    wait_until(cycle + cycles + 3);
  endtask

  function void schedule_reset(longint from, longint to);
    reset_from.push_back(from);
    reset_to.push_back(to);
  endfunction

  // rst_ni falls at a time step of cycle from (1 to 9, see reset_fall_step) and rises with the
  // inputs of cycle to; a fall before step 5 is set up in the cycle before, so it needs one more
  // cycle of notice
  function void schedule_reset_step(longint from, longint to, int step);
    if (step < 1 || step > 9) $fatal(1, "no time step %0d in a cycle", step);
    if (from <= cycle + (step < 5 ? 1 : 0))
      fail($sformatf("reset at step %0d of cycle %0d asked for at cycle %0d", step, from, cycle));
    schedule_reset(from, to);
    reset_fall_step[from] = step;
  endfunction

  // standard start: reset, table, configuration
  task bring_up(bht_config c = null);
    wait_until(reset_to[0] + 3);
    program_table();
    if (c == null) c = detector.cfg;
    commit(c);
  endtask

  function void send_faults(longint start, bht_event ev, bht_fault faults[$],
                            bit expect_output = 1);
    phy.send_event(start, ev, faults);
    coverage.faults(faults);
    if (expect_output) t0_of_id[int'(ev.id)] = start;
  endfunction

  function void send(longint start, bht_event ev, bit expect_output = 1);
    bht_fault none[$];
    send_faults(start, ev, none, expect_output);
  endfunction

  // lock event at start, the events that follow go at start + 36 k
  function longint lock_at(longint start);
    bht_event ev = gen.empty_event();
    send(start, ev, 0);
    return start;
  endfunction

  function longint next_start(int margin = 40);
    longint start = phy.last_cycle + 2;
    if (start < cycle + margin) start = cycle + margin;
    return start;
  endfunction

  // wait for the links to drain and the last event to leave
  task drain(int extra = 0);
    while (!phy.idle() || apb.requests.size() > 0) @(cycle_done);
    wait_cycles(latency + PeriodCycles + 20 + extra);
  endtask

  function void report_errors();
    foreach (error_log[i]) $display("env: %s", error_log[i]);
    foreach (scoreboard.error_log[i]) $display("scoreboard: %s", scoreboard.error_log[i]);
    foreach (monitor.error_log[i]) $display("monitor: %s", monitor.error_log[i]);
  endfunction

  function int total_errors();
    return errors + scoreboard.errors + monitor.errors;
  endfunction

  task finish();
    if (t0_of_id.size() > 0 && checked_events == 0)
      fail($sformatf("no event latency-checked, although %0d events were sent with output expected",
                     t0_of_id.size()));
    $display(
        "summary: %0d cycles, %0d output frames checked against the model, %0d words, %0d events latency-checked (%0d to %0d cycles)",
        cycle, scoreboard.frames_checked, scoreboard.words_checked, checked_events,
        checked_events ? latency_min : 0, latency_max);
    if (total_errors() != 0) begin
      report_errors();
      $fatal(1, "%0d errors", total_errors());
    end
    $display("TEST PASSED");
    $finish;
  endtask
endclass
