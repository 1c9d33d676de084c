module tb_accumulator;
  import bht_pkg::*;
  import acc_tb_pkg::*;

  localparam longint Watchdog = 200000;
  localparam int unsigned Lanes = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic pop_valid;
  logic [1:0] pop_index;
  logic [5:0] pop_addr;
  sector_stub_t [Lanes-1:0] pop_stub;
  logic truncated;
  logic [KWidth-1:0] k_field;
  sched_t scan;
  logic [CountWidth-1:0] threshold;

  logic row_valid;
  logic row_parity;
  logic [RowWidth-1:0] row_index;
  bin_t [NumCols-1:0] row_bins;
  candidate_t [1:0][NumCands-1:0] list;
  sector_flags_t [1:0] flags;
  logic overflow_pulse;

  bht_accumulator u_accumulator (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .flush_i              (flush),
      .dist_acc_pop_valid_i (pop_valid),
      .dist_acc_pop_parity_i(pop_index[0]),
      .dist_acc_pop_stub_i  (pop_stub),
      .sched_acc_k_field_i  (k_field),
      .sched_scan_i         (scan),
      .acc_peak_row_valid_o (row_valid),
      .acc_peak_row_parity_o(row_parity),
      .acc_peak_row_index_o (row_index),
      .acc_peak_row_bins_o  (row_bins)
  );

  bht_peak_finder u_peak_finder (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .flush_i               (flush),
      .dist_peak_pop_valid_i (pop_valid),
      .dist_peak_pop_parity_i(pop_index[0]),
      .dist_peak_pop_addr_i  (pop_addr),
      .dist_peak_truncated_i (truncated),
      .sched_peak_start_i    (scan.start),
      .sched_peak_parity_i   (scan.index[0]),
      .sched_peak_threshold_i(threshold),
      .acc_peak_row_valid_i  (row_valid),
      .acc_peak_row_parity_i (row_parity),
      .acc_peak_row_index_i  (row_index),
      .acc_peak_row_bins_i   (row_bins),
      .peak_assoc_list_o     (list),
      .peak_assoc_flags_o    (flags),
      .peak_reg_overflow_o   (overflow_pulse)
  );

  always #5 clk = ~clk;

  // cycle k runs from rising edge k to rising edge k + 1
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  sector_event events[$];
  event_maker maker = new();
  int unsigned event_number = 0;
  longint flush_cycles[$];
  longint reset_start = -1;
  longint reset_end = -1;
  longint scan_reset_start = -1;
  longint scan_reset_end = -1;
  longint last_cycle = 0;
  int checks = 0;

  function automatic void add_event(sector_event ev, longint t0);
    ev.t0 = t0;
    ev.number = event_number++;
    ev.compute();
    events.push_back(ev);
    if (t0 + 2 * Period + OfsScan > last_cycle) last_cycle = t0 + 2 * Period + OfsScan;
  endfunction

  // a disruption at cycle f drops every event still in flight
  function automatic void drop_from(longint f);
    foreach (events[i]) begin
      if (events[i].t0 + 2 * Period + OfsScan > f && events[i].stop_cycle > f) begin
        events[i].stop_cycle = f;
      end
    end
  endfunction

  function automatic bit event_complete(sector_event ev);
    return ev.stop_cycle >= ev.t0 + 2 * Period + OfsScan;
  endfunction

  function automatic void expect_peaks(sector_event ev, int rows[$], int cols[$], bit overflow);
    if (ev.exp_peaks.size() != rows.size() || ev.exp_overflow != overflow) begin
      $fatal(1, "model: %s gives %0d peaks, overflow %0d, documented %0d, %0d", ev.name,
             ev.exp_peaks.size(), ev.exp_overflow, rows.size(), overflow);
    end
    foreach (rows[i]) begin
      if (ev.exp_peaks[i].row != rows[i] || ev.exp_peaks[i].col != cols[i]) begin
        $fatal(1, "model: %s peak %0d at (%0d,%0d), documented (%0d,%0d)", ev.name, i,
               ev.exp_peaks[i].row, ev.exp_peaks[i].col, rows[i], cols[i]);
      end
    end
  endfunction

  // directed events at field constant zero, one bin per point
  function automatic sector_event shape_event(string name, int rows[$], int cols[$], int counts[$],
                                              int thr);
    sector_event ev;
    int slot;
    ev = new(name);
    ev.k_field = '0;
    ev.threshold = CountWidth'(thr);
    ev.truncated = 1'($urandom);
    slot = 0;
    foreach (rows[i]) event_maker::fill_bin(ev, slot, rows[i], cols[i], counts[i]);
    ev.compute();
    return ev;
  endfunction

  // input drive, at the falling edge of each cycle
  always @(negedge clk) begin
    logic [63:0] junk;
    pop_valid = 1'b0;
    pop_index = 2'($urandom);
    pop_addr  = 6'($urandom);
    for (int lane = 0; lane < Lanes; lane++) begin
      junk = {$urandom, $urandom};
      pop_stub[lane] = junk[$bits(sector_stub_t)-1:0];
    end
    truncated = 1'($urandom);
    k_field   = KWidth'($urandom);
    scan      = '{start: 1'b0, index: 2'($urandom)};
    threshold = CountWidth'($urandom);
    flush     = 1'b0;

    foreach (flush_cycles[i]) if (flush_cycles[i] == cycle) flush = 1'b1;
    rst_n = !(cycle < 3 || (cycle >= reset_start && cycle < reset_end) ||
        (cycle >= scan_reset_start && cycle < scan_reset_end));

    foreach (events[i]) begin
      automatic sector_event ev = events[i];
      automatic longint w = cycle - ev.fill_start();
      automatic longint s = cycle - ev.scan_start();
      if (cycle >= ev.stop_cycle) continue;
      if (w >= 0 && w < Period) begin
        pop_valid = 1'b1;
        pop_index = 2'(ev.number);
        pop_addr  = 6'(w);
        pop_stub  = {ev.pops[w][1], ev.pops[w][0]};
        k_field   = ev.k_field;
        if (w == Period - 1) truncated = ev.truncated;
      end
      if (s == 0) scan = '{start: 1'b1, index: 2'(ev.number)};
      if (s >= 0 && s < Period) threshold = ev.threshold;
    end
  end

  // checks, at the falling edge after the drive
  always @(negedge clk) begin
    #1;
    if (rst_n && row_valid) begin
      automatic bit found = 1'b0;
      foreach (events[i]) begin
        automatic sector_event ev = events[i];
        if (ev.scan_start() + 1 + longint'(row_index) == cycle && cycle <= ev.stop_cycle) begin
          found = 1'b1;
          if (row_parity != ev.number[0])
            $fatal(1, "%s: row %0d from the wrong bank", ev.name, row_index);
          for (int c = 0; c < NumCols; c++) begin
            automatic
            int
            count = (ev.exp_votes[row_index][c] > CountMax) ? CountMax : ev.exp_votes[row_index][c];
            if (row_bins[c].mask != ev.exp_mask[row_index][c] || int'(row_bins[c].count) != count) begin
              $fatal(1, "%s: bin (%0d,%0d) is mask %b count %0d, expected mask %b count %0d",
                     ev.name, row_index, c, row_bins[c].mask, row_bins[c].count,
                     ev.exp_mask[row_index][c], count);
            end
          end
          if (row_index == RowWidth'(NumRows - 1)) ev.checked_rows = 1'b1;
          checks++;
        end
      end
      if (!found) $fatal(1, "row %0d scanned at cycle %0d with no event", row_index, cycle);
    end

    if (rst_n && overflow_pulse) begin
      automatic bit found = 1'b0;
      foreach (events[i]) begin
        automatic sector_event ev = events[i];
        if (cycle >= ev.scan_start() + NumRows && cycle <= ev.t0 + OfsPeakDone) begin
          found = 1'b1;
          ev.overflow_pulses++;
        end
      end
      if (!found) $fatal(1, "overflow pulse at cycle %0d with no event", cycle);
    end

    // a reset drops every event, so both lists stay empty until the next scan
    if (rst_n) begin
      automatic longint released = (reset_end >= 0 && cycle >= reset_end) ? reset_end : 3;
      automatic longint next_scan = -1;
      if (scan_reset_end >= 0 && cycle >= scan_reset_end) released = scan_reset_end;
      foreach (events[i]) begin
        automatic sector_event ev = events[i];
        if (ev.scan_start() < released || ev.stop_cycle <= ev.scan_start()) continue;
        if (next_scan < 0 || ev.scan_start() < next_scan) next_scan = ev.scan_start();
      end
      if (next_scan >= 0 && cycle < next_scan) begin
        for (int parity = 0; parity < 2; parity++) begin
          if (flags[parity].truncated || flags[parity].overflow) begin
            $fatal(1, "flags of parity %0d set at cycle %0d after a reset", parity, cycle);
          end
          for (int j = 0; j < NumCands; j++) begin
            if (list[parity][j].valid) begin
              $fatal(1, "candidate %0d of parity %0d valid at cycle %0d after a reset", j, parity,
                     cycle);
            end
          end
        end
      end
    end

    foreach (events[i]) begin
      automatic sector_event ev = events[i];
      automatic int parity = ev.number % 2;
      if (cycle < ev.t0 + OfsPeakDone || cycle >= ev.t0 + 2 * Period + OfsScan) continue;
      if (cycle >= ev.stop_cycle) continue;
      if (flags[parity].truncated != ev.truncated || flags[parity].overflow != ev.exp_overflow) begin
        $fatal(1, "%s: flags truncated %0d overflow %0d, expected %0d %0d at cycle %0d", ev.name,
               flags[parity].truncated, flags[parity].overflow, ev.truncated, ev.exp_overflow,
               cycle);
      end
      for (int j = 0; j < NumCands; j++) begin
        automatic candidate_t got = list[parity][j];
        if (j < ev.exp_peaks.size()) begin
          automatic peak_t want = ev.exp_peaks[j];
          if (!got.valid || int'(got.row) != want.row || int'(got.col) != want.col
              || got.mask != want.mask || int'(got.count) != want.count) begin
            $fatal(
                1,
                "%s: candidate %0d is valid %0d (%0d,%0d) mask %b count %0d, expected (%0d,%0d) mask %b count %0d",
                ev.name, j, got.valid, got.row, got.col, got.mask, got.count, want.row, want.col,
                want.mask, want.count);
          end
        end else if (got.valid) begin
          $fatal(1, "%s: candidate %0d valid, expected %0d candidates", ev.name, j,
                 ev.exp_peaks.size());
        end
      end
      ev.checked_list = 1'b1;
      checks++;
    end
  end

  initial begin
    int seed;
    longint t0;
    sector_event ev;
    int rows[$];
    int cols[$];
    int counts[$];

    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));

    // directed plateaus, consecutive events
    t0 = 20;
    ev = shape_event("single, horizontal, vertical", '{5, 12, 12, 20, 21}, '{5, 3, 4, 8, 8},
                     '{5, 5, 5, 5, 5}, 5);
    expect_peaks(ev, '{5, 12, 20}, '{5, 4, 8}, 1'b0);
    add_event(ev, t0);
    t0 += Period;

    ev = shape_event(
        "diagonals and square",
        '{15, 16, 3, 4, 25, 25, 26, 26},
        '{20, 21, 28, 27, 25, 26, 25, 26},
        '{5, 5, 5, 5, 5, 5, 5, 5},
        5
    );
    expect_peaks(ev, '{3, 15, 25}, '{28, 20, 26}, 1'b0);
    add_event(ev, t0);
    t0 += Period;

    ev = shape_event(
        "staircase and crossing",
        '{10, 10, 9, 9, 10, 10, 11},
        '{4, 5, 6, 7, 10, 12, 11},
        '{5, 5, 5, 5, 5, 5, 5},
        5
    );
    expect_peaks(ev, '{9, 10, 10}, '{7, 12, 10}, 1'b0);
    add_event(ev, t0);
    t0 += Period;

    // last pops of the window vote into row 0
    ev = shape_event("last stub into row 0", '{0, 0, 12}, '{0, 31, 12}, '{4, 4, 20}, 5);
    ev.pops[Period-1][0] = event_maker::point_stub(0, 31, 4);
    ev.pops[Period-1][1] = event_maker::point_stub(0, 0, 4);
    ev.compute();
    expect_peaks(ev, '{0, 0, 12}, '{31, 0, 12}, 1'b0);
    add_event(ev, t0);
    t0 += Period;

    // saturation, both lanes of one cycle on one bin
    ev = shape_event("saturation", '{16, 8, 24}, '{16, 8, 24}, '{10, 7, 2}, 1);
    expect_peaks(ev, '{8, 16, 24}, '{8, 16, 24}, 1'b0);
    if (ev.exp_votes[16][16] != 10 || ev.exp_mask[16][16] != 7'h7f)
      $fatal(1, "model: saturation bin");
    add_event(ev, t0);
    t0 += Period;

    // sixteen peaks in one row, then more
    rows.delete();
    cols.delete();
    counts.delete();
    for (int c = 0; c < NumCols; c += 2) begin
      rows.push_back(3);
      cols.push_back(c);
      counts.push_back(1);
    end
    for (int c = 1; c < 9; c += 2) begin
      rows.push_back(20);
      cols.push_back(c);
      counts.push_back(2);
    end
    ev = shape_event("overflow after a full row", rows, cols, counts, 1);
    add_event(ev, t0);
    if (!ev.exp_overflow || ev.exp_peaks[0].col != 30 || ev.exp_peaks[15].col != 0) begin
      $fatal(1, "model: full row overflow");
    end
    t0 += Period;

    rows.delete();
    cols.delete();
    counts.delete();
    for (int c = 0; c < 20; c += 2) begin
      rows.push_back(1);
      cols.push_back(c);
      counts.push_back(3);
    end
    for (int c = 1; c < 20; c += 2) begin
      rows.push_back(5);
      cols.push_back(c);
      counts.push_back(3);
    end
    ev = shape_event("overflow across rows", rows, cols, counts, 3);
    add_event(ev, t0);
    if (!ev.exp_overflow || ev.exp_peaks[15].row != 5 || ev.exp_peaks[15].col != 9) begin
      $fatal(1, "model: overflow across rows");
    end
    t0 += Period;

    // thresholds
    ev = shape_event("threshold 5", '{10, 20}, '{10, 20}, '{4, 5}, 5);
    expect_peaks(ev, '{20}, '{20}, 1'b0);
    add_event(ev, t0);
    t0 += Period;

    ev = shape_event("threshold 0", '{10, 20}, '{10, 20}, '{1, 2}, 0);
    expect_peaks(ev, '{10, 20}, '{10, 20}, 1'b0);
    add_event(ev, t0);
    t0 += Period;

    ev = shape_event("threshold 7", '{10, 20}, '{10, 20}, '{6, 7}, 7);
    expect_peaks(ev, '{20}, '{20}, 1'b0);
    add_event(ev, t0);
    t0 += Period;

    // the top row of one event must not shadow the bottom row of the next
    ev = shape_event("top row", '{31, 31}, '{5, 6}, '{6, 1}, 1);
    expect_peaks(ev, '{31}, '{5}, 1'b0);
    add_event(ev, t0);
    t0 += Period;

    ev = shape_event("bottom row after top row", '{0, 0}, '{5, 7}, '{2, 2}, 1);
    expect_peaks(ev, '{0, 0}, '{7, 5}, 1'b0);
    add_event(ev, t0);
    t0 += Period;

    // random events back to back
    for (int i = 0; i < 40; i++) begin
      add_event(maker.random_event($sformatf("random %0d", i)), t0);
      t0 += Period;
    end

    // flush in the middle of a scan, then a fresh burst
    for (int i = 0; i < 6; i++) begin
      add_event(maker.random_event($sformatf("before flush %0d", i)), t0);
      t0 += Period;
    end
    flush_cycles.push_back(t0 - 3 * Period + OfsScan + 10);
    drop_from(flush_cycles[$]);
    t0 = flush_cycles[$] + 100;
    for (int i = 0; i < 6; i++) begin
      add_event(maker.random_event($sformatf("after flush %0d", i)), t0);
      t0 += Period;
    end

    // reset in the middle of the votes, then a fresh burst
    for (int i = 0; i < 6; i++) begin
      add_event(maker.random_event($sformatf("before reset %0d", i)), t0);
      t0 += Period;
    end
    reset_start = t0 - 2 * Period + OfsFill + 20;
    reset_end   = reset_start + 4;
    drop_from(reset_start);
    t0 = reset_end + 100;
    for (int i = 0; i < 6; i++) begin
      add_event(maker.random_event($sformatf("after reset %0d", i)), t0);
      t0 += Period;
    end

    // reset while the peak row of an event is in the peak finder, which holds row 0 in its
    // second stage three cycles after the scan start
    ev = shape_event("scan reset", '{0}, '{20}, '{CountMax}, 1);
    expect_peaks(ev, '{0}, '{20}, 1'b0);
    add_event(ev, t0);
    scan_reset_start = ev.scan_start() + 3;
    scan_reset_end   = scan_reset_start + 4;
    drop_from(scan_reset_start);
    t0 = scan_reset_end + 100;
    for (int i = 0; i < 3; i++) begin
      add_event(maker.random_event($sformatf("after scan reset %0d", i)), t0);
      t0 += Period;
    end

    while (cycle < last_cycle + 10) begin
      @(posedge clk);
      if (cycle > Watchdog) $fatal(1, "watchdog at cycle %0d", cycle);
    end

    foreach (events[i]) begin
      automatic sector_event e = events[i];
      if (!event_complete(e)) continue;
      if (!e.checked_rows || !e.checked_list) $fatal(1, "%s was not checked", e.name);
      if (e.overflow_pulses != int'(e.exp_overflow)) begin
        $fatal(1, "%s: %0d overflow pulses, expected %0d", e.name, e.overflow_pulses,
               e.exp_overflow);
      end
    end
    begin
      int peaks = 0;
      int overflows = 0;
      int saturated = 0;
      foreach (events[i]) begin
        if (!event_complete(events[i])) continue;
        peaks += events[i].exp_peaks.size();
        overflows += events[i].exp_overflow;
        foreach (events[i].exp_votes[r, c]) saturated += (events[i].exp_votes[r][c] > CountMax);
      end
      $display("%0d events, %0d peaks, %0d overflows, %0d saturated bins, %0d checks, %0d cycles",
               events.size(), peaks, overflows, saturated, checks, cycle);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
