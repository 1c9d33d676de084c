// cycle arithmetic mixes int and longint on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// commits at every phase of a period, shifted frames, then re-lock and clear on silent links
class bht_cover_control_test extends bht_physics_test;
  function new(bht_env env);
    super.new(env, "cover_control");
  endfunction

  task run();
    longint first;
    bht_event events[$];
    bht_config c;
    bht_fault early[$];
    bht_fault late[$];
    bht_fault fault;
    bit [31:0] data;
    start(first);
    for (int i = 0; i < 40; i++) events.push_back(env.gen.physics_event(4, 0, 0, 20));
    send_all(first, events);

    // after an empty event one link early by half the skew budget, then one late by exactly the
    // budget; nothing follows on the links, so the late frame keeps its tail
    fault = new(FaultShift, 3, 0, -int'(Skew / 2));
    early.push_back(fault);
    fault = new(FaultShift, 5, 0, Skew);
    late.push_back(fault);
    env.send(first + PeriodCycles * 40, env.gen.empty_event(), 0);
    env.send_faults(first + PeriodCycles * 41, env.gen.physics_event(4, 0, 0, 20), early);
    env.send_faults(first + PeriodCycles * 42, env.gen.physics_event(4, 0, 0, 20), late);

    // one commit per period, each one cycle later in its period than the last
    c = env.active.copy();
    for (int i = 0; i < PeriodCycles; i++) begin
      env.wait_until(first + PeriodCycles * (i + 1) + i);
      c.vertex_window = i % 6;
      c.peak_threshold = 4 + i % 2;
      env.write(AddrStageBase + 4, c.word(1));
      env.write(AddrStageBase + 28, c.word(7));
      env.write(AddrCtrl, 32'h1);
    end
    env.drain();
    check_clean(events);

    // re-lock with silent links, then clear and re-lock again while unlocked
    env.monitor.allow_cut = 1;
    env.write(AddrCtrl, 32'h2);
    env.wait_cycles(PeriodCycles);
    env.read(AddrStatus, data);
    if (data[0]) env.fail("STATUS.LOCKED high after a re-lock without traffic");
    env.write(AddrCtrl, 32'h4);
    env.read(AddrEventCount, data);
    env.write(AddrCtrl, 32'h2);
    env.wait_cycles(PeriodCycles);
    $display("cover_control: %0d commits in consecutive periods at every phase", PeriodCycles);
  endtask
endclass

// a long and a one-cycle reset under traffic, each ended with a write pending
class bht_cover_reset_test extends bht_physics_test;
  function new(bht_env env);
    super.new(env, "cover_reset");
  endfunction

  // reset while frames come in and leave, a write completes in the first cycle out of reset
  task reset_with_write(int length, bit [31:0] value);
    longint rise, out_of_reset;
    bht_apb_item item;
    rise = env.cycle + 1 + length;
    out_of_reset = rise + 2;
    env.schedule_reset(env.cycle + 1, rise);
    env.wait_until(env.cycle + 1);
    env.phy.flush();
    item = new();
    item.write = 1;
    item.addr = AddrStageBase + 28;
    item.wdata = value;
    env.apb.post(item);
    for (int i = 0; i < 6; i++)
      env.send(out_of_reset + PeriodCycles * i, env.gen.physics_event(3, 0, 0, 30), i > 1);
    while (!item.done) env.wait_cycles(1);
    if (item.done_cycle != out_of_reset || item.slverr)
      env.fail($sformatf(
               "write pending over a %0d-cycle reset completed at cycle %0d, expected cycle %0d",
               length,
               item.done_cycle,
               out_of_reset
               ));
    env.read_check(AddrStageBase + 28, value & bht_config::word_mask(7), "staging word 7");
  endtask

  task run();
    longint first;
    bht_event events[$];
    env.monitor.allow_cut = 1;
    start(first);
    for (int i = 0; i < 20; i++) events.push_back(env.gen.physics_event(3, 0, 0, 30));
    send_all(first, events);
    env.wait_until(first + env.latency + 4 * PeriodCycles + 7);
    reset_with_write(12, 32'h0003_1000);
    env.wait_until(env.cycle + env.latency + 3 * PeriodCycles + 20);
    reset_with_write(1, 32'h0002_095D);
    env.drain();
    $display("cover_reset: resets of 12 and 1 cycles under traffic, writes in the first cycle out");
  endtask
endclass

// truncation in every sector, sectors with 15, 16 and 17 peaks, and a plateau of six bins
class bht_cover_sectors_test extends bht_hough_peaks_test;
  function new(bht_env env);
    super.new(env);
    name = "cover_sectors";
  endfunction

  // every slot of every link that reaches the sector sends a copy there
  function bht_event flood(int sector, bht_config c);
    bht_event ev = env.gen.new_event();
    for (int l = 0; l < NumLinks; l++)
    for (int k = 0; k < StubsPerFrame; k++) ev.slots[l][k] = link_stub(l, sector, c);
    return ev;
  endfunction

  // single-bin peaks three bins apart
  function bht_event peak_grid(int sector, int count, bht_config c);
    cell_t cells[$];
    for (int i = 0; i < count; i++) cells.push_back('{6 + 3 * (i / 5), 6 + 3 * (i % 5)});
    return shape(sector, cells, c);
  endfunction

  task run();
    longint first;
    bht_config c = env.detector.cfg.copy();
    bht_event events[$];
    int flooded[NumSectors];
    c.bend_tol = 15;
    env.gen.bend_noise = 0.0;
    if (env.estimator_en) c.residual_cut = 4095;
    start(first, c);

    for (int s = 0; s < NumSectors; s++) begin
      events.push_back(flood(s, c));
      flooded[s] = copies_to(events[$], s, c);
      $display("cover_sectors: sector %0d flooded with %0d copies", s, flooded[s]);
    end
    for (int count = 15; count <= 17; count++) events.push_back(peak_grid(count == 16 ? 4 : 2, count, c));
    events.push_back(shape(2, '{'{12, 5}, '{12, 6}, '{11, 7}, '{11, 8}, '{10, 9}, '{10, 10}}, c));
    send_all(first, events);
    env.drain();

    for (int s = 0; s < NumSectors; s++) begin
      bht_out_event out = output_of(events[s].id);
      if (out == null) env.fail($sformatf("no output for the flood of sector %0d", s));
      else if (out.truncated[s] != (flooded[s] > SpecSectorCap))
        env.fail($sformatf(
                 "flood of sector %0d with %0d copies: truncation flags %02h",
                 s,
                 flooded[s],
                 out.truncated
                 ));
    end
    // a link carries at most 16 stubs, so a grid can lose layers and is judged by the model only
    for (int i = 0; i < 3; i++) begin
      bht_out_event out = output_of(events[NumSectors+i].id);
      if (out == null) env.fail($sformatf("no output for the grid of %0d peaks", 15 + i));
      else
        $display("cover_sectors: grid of %0d peaks gives %0d tracks, overflow flags %02h", 15 + i,
                 out.tracks.size(), out.overflow);
    end
  endtask
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on DECLFILENAME
// verilator lint_on UNUSEDSIGNAL
