module tb_distributor;
  import bht_pkg::*;
  import dist_tb_pkg::*;

  localparam longint MaxCycles = 200000;
  localparam int unsigned CfgWords = ($bits(cfg_t) + 31) / 32;
  localparam int HeadCycles = SectorCap / NumPairs;
  localparam int WorstFill = 2 * SectorCap - 2 * (Period + HeadCycles - 1 + LatDistPop - FillDelay);
  localparam int FlushSteps[7] = '{
      0,
      StubCycles - 1,
      FillDelay - 1,
      FillDelay,
      Period + LatDistPop - 2,
      FillDelay + Period - 2,
      FillDelay + Period - 1
  };

  logic clk;
  logic rst_ni;
  logic flush;
  sched_t sched_dist_in;
  cfg_t sched_dist_in_cfg;
  sched_t sched_fill;
  geom_stub_t [NumPairs-1:0] geom_stub;
  logic pop_valid;
  logic [1:0] pop_index;
  logic [5:0] pop_addr;
  sector_stub_t [NumSectors-1:0][1:0] pop_stub;
  logic [NumSectors-1:0] truncated;
  logic [NumSectors-1:0][3:0] trunc_count;

  bht_distributor u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_ni),
      .flush_i                (flush),
      .sched_dist_in_i        (sched_dist_in),
      .sched_dist_in_cfg_i    (sched_dist_in_cfg),
      .sched_fill_i           (sched_fill),
      .geom_dist_stub_i       (geom_stub),
      .dist_sector_pop_valid_o(pop_valid),
      .dist_sector_pop_index_o(pop_index),
      .dist_sector_pop_addr_o (pop_addr),
      .dist_sector_pop_stub_o (pop_stub),
      .dist_sector_truncated_o(truncated),
      .dist_reg_trunc_o       (trunc_count),
      .dist_reg_upset_o       ()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  dist_model model;
  dist_scoreboard scoreboard;

  // intake FIFO corners, counted from the fill before a cycle and the pops and writes in it
  int fifo_corner[3][3][2];

  always @(negedge clk) begin
    if (rst_ni === 1'b1 && flush !== 1'b1) begin
      for (int sector = 0; sector < NumSectors; sector++) begin
        int fill;
        fill = int'(u_dut.sector_fill[sector]);
        if (fill <= 2) begin
          fifo_corner[fill][int'(u_dut.sector_pop_count[sector])][int'(|u_dut.sector_accepted[sector])]++;
        end
      end
    end
  end
  longint cycle;
  longint next_start;
  int event_count;
  int max_fill;

  // inputs of one cycle from the scheduled events
  function automatic void drive(longint now);
    bit cfg_held;
    logic [CfgWords*32-1:0] noise;

    sched_dist_in = '{start: 1'b0, index: 2'($urandom)};
    sched_fill = '{start: 1'b0, index: 2'($urandom)};
    for (int lane = 0; lane < NumPairs; lane++) begin
      geom_stub[lane] = dist_stub_source::random_payload();
      geom_stub[lane].valid = 1'b0;
    end
    cfg_held = 1'b0;

    for (int i = scoreboard.first_live; i < scoreboard.events.size(); i++) begin
      dist_event ev = scoreboard.events[i];
      if (ev.cancelled || now < ev.start) continue;
      if (now == ev.start) sched_dist_in = '{start: 1'b1, index: 2'(ev.number)};
      if (now == ev.start + FillDelay) sched_fill = '{start: 1'b1, index: 2'(ev.number)};
      if (now < ev.start + Period) begin
        sched_dist_in_cfg = ev.cfg;
        cfg_held = 1'b1;
      end
      if (now < ev.start + StubCycles) begin
        for (int lane = 0; lane < NumPairs; lane++) begin
          if (ev.stubs[now-ev.start][lane].valid) geom_stub[lane] = ev.stubs[now-ev.start][lane];
        end
      end
    end

    // the configuration is only promised while an event holds it
    if (!cfg_held) begin
      for (int word = 0; word < CfgWords; word++) noise[word*32+:32] = $urandom;
      sched_dist_in_cfg = cfg_t'(noise[$bits(cfg_t)-1:0]);
    end
  endfunction

  task automatic step(bit flush_now = 1'b0, bit reset_now = 1'b0);
    @(posedge clk);
    #1;
    cycle++;
    // the schedule is in reset too, while a flush still shows its own cycle's pulses
    if (reset_now) scoreboard.flush(cycle);
    drive(cycle);
    flush  = flush_now;
    rst_ni = !reset_now;
    if (flush_now) scoreboard.flush(cycle);
    @(negedge clk);
    scoreboard.check(cycle, pop_valid, pop_index, pop_addr, pop_stub, truncated, trunc_count);
    for (int sector = 0; sector < NumSectors; sector++) begin
      if (int'(u_dut.sector_fill[sector]) > max_fill) max_fill = int'(u_dut.sector_fill[sector]);
    end
    if (cycle > MaxCycles) $fatal(1, "watchdog: cycle %0d", cycle);
  endtask

  // next event, one period after the last unless a gap is asked for
  function automatic dist_event new_event(int gap_periods = 0);
    dist_event ev;
    ev = new(event_count);
    event_count++;
    if (next_start < cycle + 1) next_start = cycle + 1;
    ev.start   = next_start + longint'(gap_periods) * Period;
    next_start = ev.start + Period;
    return ev;
  endfunction

  task automatic run_out();
    longint last_end;
    last_end = next_start + FillDelay + Period;
    while (cycle < last_end) step();
  endtask

  function automatic void fill_block(dist_event ev, int first_cycle, int cycles,
                                     bit [NumSectors-1:0] target);
    for (int stub_cycle = first_cycle; stub_cycle < first_cycle + cycles; stub_cycle++) begin
      for (int lane = 0; lane < NumPairs; lane++) begin
        ev.stubs[stub_cycle][lane] = dist_stub_source::stub_for(ev.cfg, target);
      end
    end
  endfunction

  function automatic void fill_random(dist_event ev, int percent);
    for (int stub_cycle = 0; stub_cycle < StubCycles; stub_cycle++) begin
      for (int lane = 0; lane < NumPairs; lane++) begin
        if ($urandom_range(1, 100) <= percent) begin
          ev.stubs[stub_cycle][lane] = dist_stub_source::random_stub(ev.cfg);
        end
      end
    end
  endfunction

  function automatic void expect_truncated(dist_event ev, int sector, int count);
    if (model.truncated[ev.number][sector] != count) begin
      $fatal(1, "test setup: event %0d sector %0d truncates %0d, intended %0d", ev.number, sector,
             model.truncated[ev.number][sector], count);
    end
  endfunction

  // 72 copies in the last eight stub cycles, 72 in the first eight of the next event, then 73
  task automatic test_tail_and_head();
    dist_event late;
    dist_event early;
    dist_event over;
    bit [NumSectors-1:0] single;
    bit [NumSectors-1:0] corner;

    single = NumSectors'(1) << 5;
    late   = new_event();
    fill_block(late, StubCycles - 8, 8, single);
    early = new_event();
    fill_block(early, 0, 8, single);
    over = new_event();
    fill_block(over, 0, 8, single);
    over.stubs[8][0] = dist_stub_source::stub_for(over.cfg, single);
    scoreboard.schedule(late);
    scoreboard.schedule(early);
    scoreboard.schedule(over);
    expect_truncated(late, 5, 0);
    expect_truncated(early, 5, 0);
    expect_truncated(over, 5, 1);

    // the same with every copy going to four sectors
    corner = NumSectors'(4'b1111) << 2;
    late   = new_event();
    fill_block(late, StubCycles - 8, 8, corner);
    early = new_event();
    fill_block(early, 0, 8, corner);
    scoreboard.schedule(late);
    scoreboard.schedule(early);
    for (int sector = 2; sector < 6; sector++) begin
      expect_truncated(late, sector, 0);
      expect_truncated(early, sector, 0);
    end
    run_out();
    if (max_fill < WorstFill) begin
      $fatal(1, "tail and head test reached a fill of only %0d, expected %0d", max_fill, WorstFill);
    end
  endtask

  task automatic test_corner();
    dist_event ev;
    bit [NumSectors-1:0] corner;
    ev = new_event(1);
    corner = NumSectors'(4'b1111) << 4;
    ev.stubs[5][3] = dist_stub_source::stub_for(ev.cfg, corner);
    ev.stubs[5][4] = dist_stub_source::stub_for(ev.cfg, NumSectors'(4'b1111));
    ev.stubs[6][0] = dist_stub_source::stub_for(ev.cfg, NumSectors'(2'b11) << 6);
    scoreboard.schedule(ev);
    for (int sector = 0; sector < NumSectors; sector++) begin
      if (model.accepted[ev.number][sector] != ((sector >= 4) ? 1 + int'(sector >= 6) : 1)) begin
        $fatal(1, "test setup: corner stubs reach sector %0d %0d times", sector,
               model.accepted[ev.number][sector]);
      end
    end
    run_out();
  endtask

  task automatic test_mid_event_truncation();
    dist_event ev;
    ev = new_event(1);
    fill_block(ev, 0, 12, NumSectors'(1) << 2);
    fill_block(ev, 12, 20, NumSectors'(1) << 6);
    scoreboard.schedule(ev);
    expect_truncated(ev, 2, 12 * NumPairs - SectorCap);
    expect_truncated(ev, 6, 20 * NumPairs - SectorCap);
    ev = new_event();
    fill_random(ev, 100);
    scoreboard.schedule(ev);
    run_out();
  endtask

  task automatic test_full_events(int count);
    for (int i = 0; i < count; i++) begin
      dist_event ev;
      ev = new_event();
      if (i % 4 == 3) begin
        fill_block(ev, 0, StubCycles, NumSectors'(1) << (i % NumSectors));
      end else begin
        ev.cfg = dist_stub_source::random_cfg();
        fill_random(ev, 100);
      end
      scoreboard.schedule(ev);
    end
    run_out();
  endtask

  // a flush at a random point of back-to-back traffic, then traffic again
  task automatic test_flush();
    longint flush_at;
    for (int i = 0; i < 4; i++) begin
      dist_event ev;
      ev = new_event();
      fill_random(ev, 60);
      scoreboard.schedule(ev);
    end
    flush_at = scoreboard.events[scoreboard.events.size()-3].start +
        longint'($urandom_range(0, 3 * Period));
    while (cycle < flush_at - 1) step();
    step(1'b1);
    for (int i = 0; i < 3; i++) begin
      dist_event ev;
      ev = new_event((i == 0) ? 1 : 0);
      fill_random(ev, 80);
      scoreboard.schedule(ev);
    end
    run_out();
  endtask

  // A flush at a fixed step of the middle one of three full events: its intake start, its
  // last stub cycle, the decision and the port cycle of its first window cycle, the first
  // copies of the next event, and the last two window cycles, the second of which decides
  // window cycle 0 of the next event.
  task automatic test_flush_at(int offset);
    dist_event cut;
    for (int i = 0; i < 3; i++) begin
      dist_event ev;
      ev = new_event((i == 0) ? 1 : 0);
      fill_random(ev, 100);
      if (i == 1) cut = ev;
      scoreboard.schedule(ev);
    end
    while (cycle < cut.start + longint'(offset) - 1) step();
    step(1'b1);
    for (int i = 0; i < 2; i++) begin
      dist_event ev;
      ev = new_event((i == 0) ? 1 : 0);
      fill_random(ev, 100);
      scoreboard.schedule(ev);
    end
    run_out();
  endtask

  // Copies to one sector that trickle in while the window pops them, so that the FIFO
  // takes writes with zero, one and two entries held and one or two popped, heads of the
  // next event that wait through a window, and a last copy of one event popped alone with
  // the next event's head behind it. Every corner of a fill up to two must be reached.
  task automatic test_fifo_corners();
    localparam int TrickleCopies[8] = '{1, 1, 1, 2, 2, 2, 0, 1};
    dist_event ev;
    bit [NumSectors-1:0] target;
    int missed;

    foreach (fifo_corner[fill, pop, write]) fifo_corner[fill][pop][write] = 0;
    target = NumSectors'(1) << 3;

    // copies from window cycle 0 on, as they are popped
    ev = new_event(1);
    foreach (TrickleCopies[i]) begin
      for (int lane = 0; lane < TrickleCopies[i]; lane++) begin
        ev.stubs[FillDelay-LatDistPop+i][lane] = dist_stub_source::stub_for(ev.cfg, target);
      end
    end
    scoreboard.schedule(ev);

    // two, one and three copies that wait through the window before their own
    ev = new_event();
    for (int stub_cycle = 0; stub_cycle < 2; stub_cycle++) begin
      ev.stubs[stub_cycle][0] = dist_stub_source::stub_for(ev.cfg, target);
    end
    scoreboard.schedule(ev);
    ev = new_event();
    ev.stubs[5][1] = dist_stub_source::stub_for(ev.cfg, target);
    scoreboard.schedule(ev);
    ev = new_event();
    for (int stub_cycle = 0; stub_cycle < 3; stub_cycle++) begin
      ev.stubs[stub_cycle][2] = dist_stub_source::stub_for(ev.cfg, target);
    end
    scoreboard.schedule(ev);

    // 71 copies, so that the last is popped alone in window cycle 35 beside the one copy of
    // the next event, once while that event's second copy is written and once without
    for (int written = 1; written >= 0; written--) begin
      ev = new_event(1);
      fill_block(ev, 0, 7, target);
      for (int lane = 0; lane < 8; lane++) begin
        ev.stubs[7][lane] = dist_stub_source::stub_for(ev.cfg, target);
      end
      scoreboard.schedule(ev);
      expect_truncated(ev, 3, 0);
      ev = new_event();
      ev.stubs[0][4] = dist_stub_source::stub_for(ev.cfg, target);
      if (written != 0) begin
        ev.stubs[FillDelay-LatDistPop][2] = dist_stub_source::stub_for(ev.cfg, target);
      end
      scoreboard.schedule(ev);
    end
    run_out();

    missed = 0;
    for (int fill = 0; fill <= 2; fill++) begin
      for (int pop = 0; pop <= fill; pop++) begin
        for (int write = 0; write <= 1; write++) begin
          if (fifo_corner[fill][pop][write] == 0) begin
            $display("FIFO corner not reached: fill %0d, %0d popped, write %0d", fill, pop, write);
            missed++;
          end
        end
      end
    end
    if (missed != 0) $fatal(1, "%0d FIFO corners not reached", missed);
  endtask

  // a reset in mid-traffic, and an event whose first stub cycle is the first cycle out of reset
  task automatic test_reset();
    longint reset_at;
    for (int i = 0; i < 3; i++) begin
      dist_event ev;
      ev = new_event();
      fill_random(ev, 70);
      scoreboard.schedule(ev);
    end
    reset_at = scoreboard.events[scoreboard.events.size()-2].start +
        longint'($urandom_range(0, 2 * Period));
    while (cycle < reset_at - 1) step();
    repeat (int'($urandom_range(1, 4))) step(1'b0, 1'b1);
    next_start = cycle + 1;
    for (int i = 0; i < 2; i++) begin
      dist_event ev;
      ev = new_event();
      fill_random(ev, 80);
      scoreboard.schedule(ev);
    end
    run_out();
  endtask

  // tag upsets of one stored copy of sector 3, applied at a falling edge
  localparam int UpsetSector = 3;
  localparam int TagLsb = $bits(dist_entry_t) - SchedIndexWidth;
  int discard_cycles;
  int dropped_copies;

  // copies that leave the upset sector's FIFO without reaching the sector
  always @(negedge clk) begin
    if (rst_ni === 1'b1 && flush !== 1'b1) begin
      if (u_dut.window_discard[UpsetSector] === 1'b1) discard_cycles++;
      if (u_dut.window_drop === 1'b1) begin
        dropped_copies += int'(u_dut.sector_fill[UpsetSector]) -
            int'(u_dut.sector_pop_count[UpsetSector]) -
            int'(u_dut.g_sector[UpsetSector].u_fifo.kept);
      end
    end
  end

  // the oldest copy in the banks, when it belongs to the event
  function automatic bit flip_stored_tag(int number, int tag_bit);
    int bank;
    int row;
    logic [$bits(dist_entry_t)-1:0] entry;
    if (u_dut.g_sector[UpsetSector].u_fifo.stored_q == '0) return 1'b0;
    bank  = int'(u_dut.g_sector[UpsetSector].u_fifo.read_q.bank);
    row   = int'(u_dut.g_sector[UpsetSector].u_fifo.read_q.row);
    entry = u_dut.g_sector[UpsetSector].u_fifo.entry_q[bank][row];
    if (entry[TagLsb+:SchedIndexWidth] != SchedIndexWidth'(number)) return 1'b0;
    entry[TagLsb+tag_bit] = ~entry[TagLsb+tag_bit];
    u_dut.g_sector[UpsetSector].u_fifo.entry_q[bank][row] = entry;
    return 1'b1;
  endfunction

  // a full sector's worth of copies to the upset sector in every event, random stubs to the others
  function automatic void fill_steady(dist_event ev);
    for (int stub_cycle = 0; stub_cycle < StubCycles; stub_cycle++) begin
      for (int lane = 0; lane < 3; lane++) begin
        if (lane * StubCycles + stub_cycle < SectorCap) begin
          ev.stubs[stub_cycle][lane] =
              dist_stub_source::stub_for(ev.cfg, NumSectors'(1) << UpsetSector);
        end
      end
      for (int lane = 3; lane < NumPairs; lane++) begin
        geom_stub_t stub;
        stub = dist_stub_source::random_stub(ev.cfg);
        if ($urandom_range(0, 1) == 0 && !dist_model::sectors_of(ev.cfg, stub) [UpsetSector]) begin
          ev.stubs[stub_cycle][lane] = stub;
        end
      end
    end
  endfunction

  // Steady traffic that fills every window of the upset sector, and one upset early in the
  // window of a copy's event. Bit 0 of an even tag turns the copy into one of the next event,
  // so that it stops its own window, which drops it and the copies behind it at its end. Bit
  // 1 turns it into one of the event two back, which its own window drops. Only that event's
  // copies change, and the sector's copies of every later event are compared as without the
  // upset.
  task automatic test_tag_upset(int tag_bit);
    dist_event target;
    int discards_before;
    int drops_before;
    bit flipped;
    longint checks_on;

    target = null;
    for (int i = 0; i < 6; i++) begin
      dist_event ev;
      ev = new_event((i == 0) ? 1 : 0);
      fill_steady(ev);
      scoreboard.schedule(ev);
      if (i > 0 && target == null && (tag_bit != 0 || ev.number % 2 == 0)) target = ev;
      if (model.accepted[ev.number][UpsetSector] != SectorCap ||
          model.truncated[ev.number][UpsetSector] != 0) begin
        $fatal(1, "test setup: event %0d gives sector %0d %0d copies", ev.number, UpsetSector,
               model.accepted[ev.number][UpsetSector]);
      end
    end

    while (cycle < target.start + FillDelay) step();
    flipped = 1'b0;
    while (!flipped && cycle < target.start + FillDelay + Period / 2) begin
      step();
      flipped = flip_stored_tag(target.number, tag_bit);
      if (flipped) begin
        // the assertions expect no upset, and are off until the changed windows are over
        $assertoff;
        discards_before = discard_cycles;
        drops_before = dropped_copies;
        scoreboard.upset_windows[target.number] = NumSectors'(1) << UpsetSector;
      end
    end
    if (!flipped) $fatal(1, "test setup: no stored copy of event %0d to upset", target.number);

    checks_on = target.start + Period + FillDelay;
    while (cycle < checks_on) step();
    $asserton;
    if (discard_cycles == discards_before && dropped_copies == drops_before) begin
      $fatal(1, "test setup: the upset of event %0d dropped no copy", target.number);
    end
    $display(
        "tag bit %0d of a copy of event %0d upset: %0d pop cycles dropped copies, %0d copies dropped at the window end",
        tag_bit, target.number, discard_cycles - discards_before, dropped_copies - drops_before);
    run_out();
  endtask

  task automatic test_random(int count);
    for (int i = 0; i < count; i++) begin
      dist_event ev;
      int density;
      ev = new_event(($urandom_range(0, 9) == 0) ? int'($urandom_range(1, 3)) : 0);
      ev.cfg = dist_stub_source::random_cfg();
      case ($urandom_range(
          0, 4
      ))
        0: density = 0;
        1: density = int'($urandom_range(1, 20));
        2: density = 100;
        default: density = int'($urandom_range(20, 100));
      endcase
      fill_random(ev, density);
      // a burst to one sector where the configuration allows it
      if ($urandom_range(0, 5) == 0) begin
        int first_cycle = int'($urandom_range(0, StubCycles - 8));
        bit [NumSectors-1:0] target = NumSectors'(1) << $urandom_range(0, NumSectors - 1);
        geom_stub_t stub;
        for (int stub_cycle = first_cycle; stub_cycle < first_cycle + 8; stub_cycle++) begin
          for (int lane = 0; lane < NumPairs; lane++) begin
            if (dist_stub_source::find_stub(ev.cfg, target, 2000, stub)) begin
              ev.stubs[stub_cycle][lane] = stub;
            end
          end
        end
      end
      scoreboard.schedule(ev);
      while (cycle + 3 * Period < ev.start) step();
    end
    run_out();
  endtask

  initial begin
    model = new();
    scoreboard = new(model);
    cycle = 0;
    next_start = 0;
    event_count = 0;
    max_fill = 0;
    discard_cycles = 0;
    dropped_copies = 0;

    rst_ni = 1'b0;
    flush = 1'b0;
    drive(0);
    repeat (4) @(posedge clk);
    #1;
    rst_ni = 1'b1;
    repeat (3) step();

    test_tail_and_head();
    $display("tail and head: maximum fill %0d of %0d", max_fill, SectorFifoDepth);
    test_corner();
    test_mid_event_truncation();
    test_full_events(12);
    test_flush();
    test_flush();
    test_reset();
    test_reset();
    foreach (FlushSteps[i]) test_flush_at(FlushSteps[i]);
    test_fifo_corners();
    test_random(300);
    test_tag_upset(0);
    test_tag_upset(1);

    $display("%0d copies, %0d windows and %0d truncation totals checked, maximum fill %0d",
             scoreboard.copies_checked, scoreboard.windows_checked, scoreboard.truncations_checked,
             max_fill);
    $display("TEST PASSED");
    $finish;
  end

endmodule
