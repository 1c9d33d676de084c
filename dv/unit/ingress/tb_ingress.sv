module tb_ingress;
  import bht_pkg::*;
  import ingress_tb_pkg::*;

  localparam longint Watchdog = 200_000;

  logic                                       clk;
  logic                                       rst_n;
  logic         [NumLinks-1:0]                rx_valid;
  logic         [NumLinks-1:0]                rx_ctrl;
  logic         [NumLinks-1:0][WordWidth-1:0] rx_data;
  cfg_t                                       cfg;
  logic                                       relock;
  lane_slot_t   [NumPairs-1:0]                lane;
  logic                                       period_start;
  logic                                       flush;
  logic                                       desc_valid;
  event_desc_t                                desc;
  logic                                       locked;
  align_count_t                               count;

  bht_ingress u_dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .rx_valid_i                (rx_valid),
      .rx_ctrl_i                 (rx_ctrl),
      .rx_data_i                 (rx_data),
      .reg_align_cfg_i           (cfg),
      .reg_align_relock_i        (relock),
      .align_geom_lane_o         (lane),
      .align_sched_period_start_o(period_start),
      .align_sched_flush_o       (flush),
      .align_sched_desc_valid_o  (desc_valid),
      .align_sched_desc_o        (desc),
      .align_reg_locked_o        (locked),
      .align_reg_count_o         (count),
      .align_reg_upset_o         ()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  link_source                  source;
  ingress_model                model;
  longint                      now;
  bit                          reset_plan   [longint];
  bit           [NumLinks-1:0] enable_plan  [longint];
  bit                          relock_plan  [longint];
  bit                          rst_value;
  bit           [NumLinks-1:0] enable_value;
  int                          descs_seen;
  int                          lanes_seen;
  int                          starts_seen;

  // one cycle: check the outputs of the cycle, then drive its inputs
  task automatic step();
    link_word_t word;
    bit [NumLinks-1:0] valid;
    bit [NumLinks-1:0] ctrl;
    bit [NumLinks-1:0][63:0] data;
    bit relock_now;
    @(negedge clk);
    now++;
    if (now > Watchdog) $fatal(1, "watchdog at cycle %0d", now);
    if (reset_plan.exists(now)) rst_value = reset_plan[now];
    if (enable_plan.exists(now)) enable_value = enable_plan[now];
    relock_now = relock_plan.exists(now);

    for (int link = 0; link < NumLinks; link++) begin
      valid[link] = source.get(link, now, word);
      ctrl[link]  = word.ctrl;
      data[link]  = word.data;
    end
    model.step(now, rst_value, valid, ctrl, data, enable_value, relock_now);
    // outputs of this cycle are still those of the last edge
    if (rst_n && rst_value) check(now);

    rx_valid = valid;
    rx_ctrl = ctrl;
    rx_data = data;
    rst_n = rst_value;
    cfg = CfgReset;
    cfg.link_enable = enable_value;
    cfg.k_field = 16'($urandom);
    relock = relock_now;
  endtask

  function automatic void fail(string what, longint cycle);
    $display("mismatch at cycle %0d: %s", cycle, what);
    $fatal(1, "ingress check failed");
  endfunction

  function automatic void check(longint cycle);
    exp_lane_t expected;
    bit exp_bit;
    exp_bit = model.exp_start.exists(cycle);
    if (period_start !== exp_bit)
      fail($sformatf("period start %b, expected %b", period_start, exp_bit), cycle);
    starts_seen += int'(period_start);
    exp_bit = model.exp_flush.exists(cycle);
    if (flush !== exp_bit) fail($sformatf("flush %b, expected %b", flush, exp_bit), cycle);
    exp_bit = model.exp_locked.exists(cycle) && model.exp_locked[cycle];
    if (locked !== exp_bit) fail($sformatf("locked %b, expected %b", locked, exp_bit), cycle);
    exp_bit = model.exp_lock.exists(cycle);
    if (count.lock !== exp_bit)
      fail($sformatf("lock count %b, expected %b", count.lock, exp_bit), cycle);

    exp_bit = model.exp_desc.exists(cycle);
    if (desc_valid !== exp_bit)
      fail($sformatf("desc valid %b, expected %b", desc_valid, exp_bit), cycle);
    if (exp_bit) begin
      descs_seen++;
      if (desc !== model.exp_desc[cycle]) begin
        for (int link = 0; link < NumLinks; link++) begin
          $display("link %0d status %s expected %s", link, desc.link_status[link].name(),
                   model.exp_desc[cycle].link_status[link].name());
        end
        fail($sformatf(
             "descriptor id %h/%h resync %b/%b",
             desc.event_id,
             model.exp_desc[cycle].event_id,
             desc.resync,
             model.exp_desc[cycle].resync
             ), cycle);
      end
      if (count.link_error !== model.exp_count[cycle].link_error ||
          count.event_done !== 1'b1 || count.resync !== model.exp_count[cycle].resync) begin
        fail("counter increments", cycle);
      end
    end else if (count.link_error !== '0 || count.event_done !== 1'b0 || count.resync !== 1'b0) begin
      fail("counter increments outside the descriptor cycle", cycle);
    end

    for (int pair = 0; pair < NumPairs; pair++) begin
      if (model.exp_lane.exists(cycle * 16 + pair)) begin
        expected = model.exp_lane[cycle*16+pair];
        lanes_seen += int'(expected.valid);
        if (lane[pair].slot !== 1'b1 || lane[pair].valid !== expected.valid ||
            lane[pair].link !== expected.link ||
            (expected.valid && lane[pair].word !== stub_word_t'(expected.word))) begin
          fail($sformatf(
               "pair %0d lane slot %b valid %b link %0d word %h, expected valid %b link %0d word %h",
               pair,
               lane[pair].slot,
               lane[pair].valid,
               lane[pair].link,
               lane[pair].word,
               expected.valid,
               expected.link,
               expected.word
               ), cycle);
        end
      end else if (lane[pair].slot !== 1'b0 || lane[pair].valid !== 1'b0) begin
        fail($sformatf(
             "pair %0d lane slot %b valid %b outside the stub cycles",
             pair,
             lane[pair].slot,
             lane[pair].valid
             ), cycle);
      end
    end
  endfunction

  task automatic run_until(longint cycle);
    while (now < cycle) step();
  endtask

  // default traffic: frames for events first..last of a cluster train at base
  function automatic void train(longint base, int first, int last, int skew[NumLinks],
                                bit [15:0] id0, ref frame_spec frames[int][NumLinks]);
    frame_spec f;
    for (int n = first; n <= last; n++) begin
      for (int link = 0; link < NumLinks; link++) begin
        f = new(link, base + Len * n + skew[link], id0 + 16'(n));
        frames[n][link] = f;
      end
    end
  endfunction

  function automatic void send(ref frame_spec frames[int][NumLinks]);
    foreach (frames[n]) begin
      for (int link = 0; link < NumLinks; link++) begin
        if (frames[n][link] != null) source.add(frames[n][link]);
      end
    end
  endfunction

  function automatic void spread_skew(ref int skew[NumLinks]);
    for (int link = 0; link < NumLinks; link++) skew[link] = $urandom_range(Skew);
    skew[$urandom_range(NumLinks-1)] = 0;
  endfunction

  function automatic bit [NumLinks-1:0] links_mask(int links[]);
    bit [NumLinks-1:0] mask;
    mask = '0;
    foreach (links[i]) mask[links[i]] = 1'b1;
    return mask;
  endfunction

  function automatic m_event event_at(longint t0, string name);
    m_event e;
    e = model.find(t0);
    if (e == null) $fatal(1, "%s: no event at %0d", name, t0);
    return e;
  endfunction

  function automatic void expect_status(string name, longint t0, int link, link_status_e status);
    m_event e;
    e = event_at(t0, name);
    if (e.status[link] != status) begin
      $fatal(1, "%s: model gives link %0d status %s at %0d, case wants %s", name, link,
             e.status[link].name(), t0, status.name());
    end
  endfunction

  function automatic void expect_all_good(string name, longint t0, bit [NumLinks-1:0] except);
    m_event e;
    e = event_at(t0, name);
    for (int link = 0; link < NumLinks; link++) begin
      if (except[link]) continue;
      if (e.status[link] != LinkGood) begin
        $fatal(1, "%s: link %0d status %s at %0d, want good", name, link, e.status[link].name(),
               t0);
      end
    end
  endfunction

  // directed cases; each ends after its last event has been checked

  // reset of the given length, traffic on a cluster train from base
  task automatic open_case(int reset_cycles, output longint start);
    start = now + 2;
    reset_plan[start] = 1'b0;
    reset_plan[start+reset_cycles] = 1'b1;
    enable_plan[start] = '1;
    model.finished.delete();
    model.locks = 0;
  endtask

  function automatic void check_good_range(string name, longint base, int first, int last,
                                           bit [NumLinks-1:0] except);
    for (int n = first; n <= last; n++) expect_all_good(name, base + Len * n, except);
  endfunction

  function automatic void check_lock_at(string name, longint base);
    if (model.locks == 0) $fatal(1, "%s: no lock", name);
    if ((model.lock_cycle - base) % Len != 0) begin
      $fatal(1, "%s: locked at %0d, off the cluster starts of %0d", name, model.lock_cycle, base);
    end
  endfunction

  task automatic case_basic();
    longint start;
    longint base;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    open_case(4, start);
    base = start + 40;
    spread_skew(skew);
    train(base, 0, 7, skew, 16'h0100, frames);
    send(frames);
    run_until(base + Len * 9 + 60);
    check_lock_at("basic", base);
    check_good_range("basic", base, 1, 7, '0);
  endtask

  // reset released at every phase of a header cluster that spans the whole skew budget
  task automatic case_reset_phase();
    longint start;
    longint base;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    for (int phase = 0; phase < Len; phase++) begin
      open_case(80, start);
      base = start + 8 + phase;
      for (int link = 0; link < NumLinks; link++) skew[link] = link % (Skew + 1);
      train(base, 0, 6, skew, 16'(phase * 64), frames);
      send(frames);
      run_until(base + Len * 7 + 60);
      check_lock_at("reset phase", base);
      for (int n = 3; n <= 6; n++) begin
        if (base + Len * n > model.lock_cycle) expect_all_good("reset phase", base + Len * n, '0);
      end
      frames.delete();
    end
  endtask

  // a stray header two cycles ahead of each cluster makes two equal windows; with
  // the first one before t_ready, neither may lock and the next stray wins
  task automatic case_equal_windows();
    longint start;
    longint base;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    open_case(20, start);
    base = start + 20 + 9;
    for (int link = 0; link < NumLinks; link++) skew[link] = link % 7;
    train(base, 0, 6, skew, 16'h1100, frames);
    for (int n = 0; n <= 6; n++) begin
      frames[n][0].cut_at = Words - 2;
      source.put(0, base + Len * n - 2, 1'b1, frames[n][0].header_word());
    end
    send(frames);
    run_until(base + Len * 7 + 60);
    if (model.lock_cycle != base + Len - 2) begin
      $fatal(1, "equal windows: locked at %0d, want %0d", model.lock_cycle, base + Len - 2);
    end
    check_good_range("equal windows", base - 2, 2, 6, links_mask('{0}));
  endtask

  // a majority window that a larger one, starting exactly D later, must override
  task automatic case_late_majority();
    longint start;
    longint base;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    open_case(4, start);
    base = start + 60;
    skew[0] = 0;
    for (int link = 1; link <= 9; link++) skew[link] = Skew;
    for (int link = 10; link < NumLinks; link++) skew[link] = Skew + link - 9;
    train(base, 0, 6, skew, 16'h1300, frames);
    send(frames);
    run_until(base + Len * 7 + 80);
    check_lock_at("late majority", base + Skew);
    for (int n = 1; n <= 6; n++)
      expect_status("late majority", base + Skew + Len * n, 0, LinkMissing);
    check_good_range("late majority", base + Skew, 1, 6, links_mask('{0}));
  endtask

  task automatic case_early_link();
    longint start;
    longint base;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    open_case(4, start);
    base = start + 60;
    spread_skew(skew);
    skew[3] = -12;
    train(base, 0, 7, skew, 16'h0200, frames);
    send(frames);
    run_until(base + Len * 8 + 60);
    check_lock_at("early link", base);
    for (int n = 1; n <= 7; n++) expect_status("early link", base + Len * n, 3, LinkMissing);
    check_good_range("early link", base, 1, 7, links_mask('{3}));
  endtask

  task automatic case_out_of_phase();
    longint start;
    longint base;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    open_case(4, start);
    base = start + 60;
    skew[0] = -6;
    for (int link = 1; link <= 8; link++) skew[link] = 0;
    for (int link = 9; link < NumLinks; link++) skew[link] = 4;
    train(base, 0, 6, skew, 16'h0300, frames);
    send(frames);
    run_until(base + Len * 7 + 60);
    check_lock_at("out of phase", base);
    for (int n = 1; n <= 6; n++) expect_status("out of phase", base + Len * n, 0, LinkMissing);
    check_good_range("out of phase", base, 1, 6, links_mask('{0}));
  endtask

  // ten silent links keep the timer from locking until software masks them
  task automatic case_silent_links();
    longint start;
    longint base;
    longint mask_at;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    open_case(4, start);
    base = start + 40;
    spread_skew(skew);
    skew[0] = 0;
    train(base, 0, 14, skew, 16'h0400, frames);
    for (int n = 0; n <= 14; n++) begin
      for (int link = 8; link < NumLinks; link++) frames[n][link] = null;
    end
    send(frames);
    mask_at = base + Len * 6 + 20;
    enable_plan[mask_at] = 18'h000FF;
    run_until(mask_at);
    if (model.locks != 0) $fatal(1, "silent links: locked with ten links silent");
    run_until(base + Len * 15 + 60);
    check_lock_at("silent links", base);
    for (int n = 8; n <= 14; n++) begin
      for (int link = 8; link < NumLinks; link++) begin
        expect_status("silent links", base + Len * n, link, LinkDisabled);
      end
    end
    check_good_range("silent links", base, 8, 14, links_mask('{8, 9, 10, 11, 12, 13, 14, 15, 16, 17}
                     ));
    enable_plan[now+1] = '1;
  endtask

  // a slipped link from the start, then every link jumps to a new id
  task automatic case_resync();
    longint start;
    longint base;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    m_event e;
    open_case(4, start);
    base = start + 40;
    spread_skew(skew);
    train(base, 0, 8, skew, 16'h0500, frames);
    for (int n = 0; n <= 8; n++) begin
      frames[n][5].event_id += 16'd1;
      if (n >= 4) begin
        for (int link = 0; link < NumLinks; link++) frames[n][link].event_id += 16'd100;
      end
    end
    send(frames);
    run_until(base + Len * 9 + 60);
    check_lock_at("resync", base);
    for (int n = 1; n <= 8; n++) begin
      e = event_at(base + Len * n, "resync");
      expect_status("resync", base + Len * n, 5, LinkMisaligned);
      if (e.resync != (n == 4)) $fatal(1, "resync: event %0d resync flag %b", n, e.resync);
      if (e.event_id != 16'h0500 + 16'(n) + ((n >= 4) ? 16'd100 : 16'd0)) begin
        $fatal(1, "resync: event %0d id %h", n, e.event_id);
      end
    end
    check_good_range("resync", base, 1, 8, links_mask('{5}));
  endtask

  // one event with single faults on several links
  task automatic fault_case(string name, int kind);
    longint start;
    longint base;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    bit [NumLinks-1:0] faulty;
    open_case(4, start);
    base = start + 40;
    spread_skew(skew);
    case (kind)
      0: begin
        train(base, 0, 6, skew, 16'h0600, frames);
        frames[3][7].event_id += 16'd9;
        faulty = links_mask('{7});
      end
      1: begin
        train(base, 0, 6, skew, 16'h0700, frames);
        frames[3][2].bad_crc = 1'b1;
        frames[3][14].flip_slot = 5;
        faulty = links_mask('{2, 14});
      end
      2: begin
        train(base, 0, 6, skew, 16'h0800, frames);
        frames[3][11] = null;
        faulty = links_mask('{11});
      end
      3: begin
        skew[4] = Skew;
        skew[6] = 2;
        train(base, 0, 6, skew, 16'h0900, frames);
        frames[3][6].header_time = base + Len * 3 + Skew + 1;
        frames[4][6] = null;
        faulty = links_mask('{6});
      end
      4: begin
        skew[13] = 4;
        train(base, 0, 6, skew, 16'h0A00, frames);
        frames[3][9].cut_at = 8;
        frames[3][13].gap_at = 10;
        frames[3][13].gap_len = 6;
        frames[3][13].cut_at = 13;
        faulty = links_mask('{9, 13});
      end
      5: begin
        skew[0] = 0;
        train(base, 0, 6, skew, 16'h0B00, frames);
        frames[3][10].ctrl_slot = 5;
        frames[3][12].stub_in_trailer = 1'b1;
        frames[3][0].ctrl_slot = 1;
        frames[3][0].header_slot = 2;
        faulty = links_mask('{0, 10, 12});
      end
      6: begin
        train(base, 0, 6, skew, 16'h0C00, frames);
        frames[3][13].link_id = 5'd14;
        faulty = links_mask('{13});
      end
      default: begin
        skew[1]  = 2;
        skew[16] = 2;
        train(base, 0, 6, skew, 16'h0D00, frames);
        frames[3][1].extra_after = 4;
        frames[3][16].early_word = 6;
        faulty = links_mask('{1, 16});
      end
    endcase
    send(frames);
    run_until(base + Len * 7 + 60);
    check_lock_at(name, base);
    case (kind)
      0: expect_status(name, base + Len * 3, 7, LinkMisaligned);
      1: begin
        expect_status(name, base + Len * 3, 2, LinkCrcError);
        expect_status(name, base + Len * 3, 14, LinkCrcError);
      end
      2: expect_status(name, base + Len * 3, 11, LinkMissing);
      3: begin
        expect_status(name, base + Len * 3, 6, LinkMissing);
        expect_status(name, base + Len * 4, 6, LinkMissing);
      end
      4: begin
        expect_status(name, base + Len * 3, 9, LinkTimeout);
        expect_status(name, base + Len * 3, 13, LinkTimeout);
      end
      5: begin
        expect_status(name, base + Len * 3, 10, LinkFraming);
        expect_status(name, base + Len * 3, 12, LinkFraming);
        expect_status(name, base + Len * 3, 0, LinkFraming);
      end
      6: expect_status(name, base + Len * 3, 13, LinkMisaligned);
      default: begin
        expect_status(name, base + Len * 3, 1, LinkFraming);
        expect_status(name, base + Len * 3, 16, LinkFraming);
      end
    endcase
    check_good_range(name, base, 1, 2, '0);
    check_good_range(name, base, 3, 3, faulty);
    check_good_range(name, base, (kind == 3) ? 5 : 4, 6, '0);
  endtask

  task automatic case_disabled();
    longint start;
    longint base;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    open_case(4, start);
    base = start + 40;
    spread_skew(skew);
    train(base, 0, 7, skew, 16'h0E00, frames);
    send(frames);
    enable_plan[base+Len*3-10] = ~18'(1 << 15);
    enable_plan[base+Len*6-10] = '1;
    run_until(base + Len * 8 + 60);
    check_lock_at("disabled", base);
    for (int n = 3; n <= 5; n++) expect_status("disabled", base + Len * n, 15, LinkDisabled);
    check_good_range("disabled", base, 1, 2, '0);
    check_good_range("disabled", base, 3, 5, links_mask('{15}));
    check_good_range("disabled", base, 6, 7, '0);
  endtask

  // re-lock request in the middle of an event
  task automatic case_relock();
    longint start;
    longint base;
    longint request;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    open_case(4, start);
    base = start + 40;
    spread_skew(skew);
    train(base, 0, 12, skew, 16'h0F00, frames);
    send(frames);
    request = base + Len * 4 + 20;
    relock_plan[request] = 1'b1;
    run_until(base + Len * 13 + 60);
    if (model.locks != 2) $fatal(1, "relock: %0d locks", model.locks);
    check_lock_at("relock", base);
    if (model.find(base + Len * 4) != null) $fatal(1, "relock: event in flight was kept");
    for (int n = 7; n <= 12; n++) begin
      if (base + Len * n > model.lock_cycle) expect_all_good("relock", base + Len * n, '0);
    end
  endtask

  // A re-lock whose flush falls three cycles before to one cycle after the
  // descriptor cycle of an event with a resync, a missing link and a CRC error.
  // The increments are expected from the re-lock rule alone: outputs up to the
  // flush cycle are those of normal operation, nothing is counted after it
  // until the timer has locked again.
  task automatic case_relock_count();
    longint start;
    longint base;
    longint cut_t0;
    longint desc_at;
    longint flush_at;
    longint relocked_at;
    longint last_at;
    int skew[NumLinks];
    int done_before;
    int done_after;
    int locks_seen;
    bit counted;
    frame_spec frames[int][NumLinks];
    align_count_t at_desc;
    int offsets[5] = '{-2, -1, 0, 1, -3};
    foreach (offsets[i]) begin
      int offset = offsets[i];
      open_case(4, start);
      base = start + 40;
      spread_skew(skew);
      // at offset -3 the re-lock request meets the header read of the next
      // event, and link 7 sends that header in the last cycle of its window
      skew[7] = Skew;
      skew[0] = 0;
      train(base, 0, 9, skew, 16'h1400 + 16'(offset * 32), frames);
      for (int n = 3; n <= 9; n++) begin
        for (int link = 0; link < NumLinks; link++) frames[n][link].event_id += 16'd100;
      end
      frames[3][11] = null;
      frames[3][2].bad_crc = 1'b1;
      send(frames);

      cut_t0 = base + Len * 3;
      desc_at = cut_t0 + DescOffset;
      flush_at = desc_at + offset;
      relocked_at = base + Len * 5 + 2 * Skew + 1;
      last_at = base + Len * 9 + DescOffset;
      relock_plan[flush_at-1] = 1'b1;
      counted = offset >= 0;

      done_before = 0;
      done_after = 0;
      locks_seen = 0;
      at_desc = '0;
      while (now < last_at) begin
        step();
        if (now < base) continue;
        if (now == desc_at) at_desc = count;
        if (count.lock) begin
          locks_seen++;
          if (now > flush_at && now != relocked_at) begin
            fail($sformatf(
                 "relock count %0d: lock after the re-lock, expected at %0d", offset, relocked_at),
                 now);
          end
        end
        if (!count.event_done) continue;
        if (now <= flush_at) done_before++;
        else if (now < relocked_at)
          fail($sformatf("relock count %0d: event counted after the flush", offset), now);
        else done_after++;
      end

      // events 1 and 2 are counted, event 3 only when its descriptor cycle is
      // not later than the flush, and events 6 to 9 after the lock to cluster 5
      if (done_before != 2 + int'(counted) || done_after != 4 || locks_seen != 2) begin
        fail($sformatf(
             "relock count %0d: %0d events before the flush, %0d after, %0d locks; expected %0d, 4, 2",
             offset,
             done_before,
             done_after,
             locks_seen,
             2 + int'(counted)
             ), now);
      end
      check_lock_at("relock count", base);
      if (at_desc.event_done !== counted || at_desc.resync !== counted ||
          at_desc.link_error[11][int'(LinkMissing)-1] !== counted ||
          at_desc.link_error[2][int'(LinkCrcError)-1] !== counted ||
          $countones(
              at_desc.link_error
          ) != (counted ? 2 : 0)) begin
        fail($sformatf(
             "relock count %0d: increments done %b resync %b missing %b crc %b, all %0d, expected %b",
             offset,
             at_desc.event_done,
             at_desc.resync,
             at_desc.link_error[11][int'(LinkMissing)-1],
             at_desc.link_error[2][int'(LinkCrcError)-1],
             $countones(
                 at_desc.link_error
             ),
             counted
             ), desc_at);
      end
      frames.delete();
    end
  endtask

  // re-lock flush at every cycle of a header window and the two after it, with
  // links at every skew, so headers and stubs reach the pins and the receivers
  // in the flush cycle
  task automatic case_relock_window();
    longint start;
    longint base;
    longint flush_at;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    for (int phase = 0; phase <= Skew + 2; phase++) begin
      open_case(4, start);
      base = start + 40;
      for (int link = 0; link < NumLinks; link++) skew[link] = link % (Skew + 1);
      train(base, 0, 8, skew, 16'h1500 + 16'(phase * 16), frames);
      send(frames);
      flush_at = base + Len * 4 + phase;
      relock_plan[flush_at-1] = 1'b1;
      run_until(base + Len * 9 + 60);
      if (model.locks != 2) $fatal(1, "relock window %0d: %0d locks", phase, model.locks);
      if (model.lock_cycle != base + Len * 5) begin
        $fatal(1, "relock window %0d: locked at %0d, want %0d", phase, model.lock_cycle,
               base + Len * 5);
      end
      if (model.find(base + Len * 4) != null) begin
        $fatal(1, "relock window %0d: event in flight was kept", phase);
      end
      check_good_range("relock window", base, 6, 8, '0);
      frames.delete();
    end
  endtask

  // reset in the middle of an event, traffic running on
  task automatic case_reset_mid();
    longint start;
    longint base;
    longint cut;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    open_case(4, start);
    base = start + 40;
    spread_skew(skew);
    train(base, 0, 12, skew, 16'h1200, frames);
    send(frames);
    cut = base + Len * 4 + 13;
    reset_plan[cut] = 1'b0;
    reset_plan[cut+3] = 1'b1;
    run_until(base + Len * 13 + 60);
    check_lock_at("reset mid", base);
    if (model.lock_cycle < cut) $fatal(1, "reset mid: no lock after the reset");
    for (int n = 7; n <= 12; n++) begin
      if (base + Len * n > model.lock_cycle) expect_all_good("reset mid", base + Len * n, '0);
    end
  endtask

  // random faults on random links
  task automatic case_random(int events);
    longint start;
    longint base;
    int skew[NumLinks];
    frame_spec frames[int][NumLinks];
    int link;
    open_case(4, start);
    base = start + 40;
    spread_skew(skew);
    train(base, 0, events, skew, 16'($urandom), frames);
    for (int n = 2; n <= events; n++) begin
      repeat ($urandom_range(
          3
      )) begin
        link = $urandom_range(NumLinks - 1);
        if (frames[n][link] == null) continue;
        case ($urandom_range(
            7
        ))
          0: frames[n][link].bad_crc = 1'b1;
          1: frames[n][link].cut_at = $urandom_range(Words - 1, 1);
          2: frames[n][link].ctrl_slot = $urandom_range(Stubs, 1);
          3: frames[n][link].stub_in_trailer = 1'b1;
          4: frames[n][link].link_id = 5'($urandom_range(NumLinks - 1));
          5: frames[n][link].event_id += 16'($urandom_range(3));
          6: frames[n][link] = null;
          default: frames[n][link].extra_after = $urandom_range(Words - 2);
        endcase
      end
    end
    send(frames);
    run_until(base + Len * (events + 1) + 60);
    check_lock_at("random", base);
  endtask

  task automatic run_cases();
    case_basic();
    case_equal_windows();
    case_late_majority();
    case_early_link();
    case_out_of_phase();
    case_silent_links();
    case_resync();
    fault_case("misaligned", 0);
    fault_case("crc", 1);
    fault_case("missing", 2);
    fault_case("late", 3);
    fault_case("timeout", 4);
    fault_case("framing", 5);
    fault_case("link id", 6);
    fault_case("consecutive", 7);
    case_disabled();
    case_relock();
    case_reset_mid();
    case_reset_phase();
    case_random(30);
    case_relock_count();
    case_relock_window();
  endtask

  initial begin
    bit [31:0] crc;
    string ascii;
    source = new();
    model = new();
    now = 0;
    rst_value = 1'b0;
    enable_value = '1;
    rst_n = 1'b0;
    rx_valid = '0;
    rx_ctrl = '0;
    rx_data = '0;
    relock = 1'b0;
    cfg = CfgReset;

    ascii = "123456789";
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 9; i++) crc = crc_serial(crc, 64'(ascii[i]), 8);
    if (crc != 32'h0376_E6E7) $fatal(1, "testbench crc check value %h", crc);

    run_cases();

    if (descs_seen == 0 || lanes_seen == 0) $fatal(1, "nothing was checked");
    $display("checked %0d descriptors, %0d period starts, %0d stub lanes", descs_seen, starts_seen,
             lanes_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
