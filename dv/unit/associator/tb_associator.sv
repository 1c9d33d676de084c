module tb_associator;
  import bht_pkg::*;
  import assoc_tb_pkg::*;

  localparam int Watchdog = 200000;
  localparam int unsigned StoreDepth = StoreSlots * Reads;

  logic clk = 1'b0;
  logic rst_ni;
  logic flush_i;
  sched_t sched_assoc;
  cfg_t sched_assoc_cfg;
  event_desc_t sched_assoc_desc;
  candidate_t [1:0][NumCands-1:0] peak_assoc_list;
  sector_flags_t [1:0] peak_assoc_flags;
  logic assoc_store_rd_en;
  logic [7:0] assoc_store_rd_addr;
  sector_stub_t [1:0] store_assoc_rd_data;
  logic line_sector_rd_parity;
  logic [3:0] line_sector_rd_cand;
  assoc_cand_t sector_line_rd_data;
  sector_flags_t [1:0] sector_merge_flags;

  bht_associator u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_ni),
      .flush_i                (flush_i),
      .sched_assoc_i          (sched_assoc),
      .sched_assoc_cfg_i      (sched_assoc_cfg),
      .sched_assoc_desc_i     (sched_assoc_desc),
      .peak_assoc_list_i      (peak_assoc_list),
      .peak_assoc_flags_i     (peak_assoc_flags),
      .assoc_store_rd_en_o    (assoc_store_rd_en),
      .assoc_store_rd_addr_o  (assoc_store_rd_addr),
      .store_assoc_rd_data_i  (store_assoc_rd_data),
      .line_sector_rd_parity_i(line_sector_rd_parity),
      .line_sector_rd_cand_i  (line_sector_rd_cand),
      .sector_line_rd_data_o  (sector_line_rd_data),
      .sector_merge_flags_o   (sector_merge_flags)
  );

  always #5 clk = ~clk;

  // stub store, read data the cycle after the address
  sector_stub_t store_mem[2][StoreDepth];

  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (assoc_store_rd_en) begin
        // a run that starts in reset has random flops until the first edge
        if (rst_ni && assoc_store_rd_addr >= 8'(StoreDepth))
          $fatal(1, "store address %0d", assoc_store_rd_addr);
        store_assoc_rd_data[lane] <= store_mem[lane][assoc_store_rd_addr];
      end else begin
        store_assoc_rd_data[lane] <= sector_stub_t'({$urandom, $urandom});
      end
    end
  end

  // test state
  int cycle = 0;
  int next_id = 0;
  int slot_index = 0;
  assoc_event plan[$];
  int plan_start[$];
  assoc_record records[2][$];
  int hold_until = -1;
  int compares = 0;
  int flag_compares = 0;
  int kept_stubs = 0;
  int events_checked = 0;
  bit pending_read = 0;
  logic pending_parity;
  logic [3:0] pending_cand;
  int pending_cycle;
  assoc_record focus = null;

  function automatic cfg_t junk_cfg();
    cfg_t cfg;
    cfg = CfgReset;
    cfg.k_field = KWidth'($urandom);
    return cfg;
  endfunction

  function automatic event_desc_t junk_desc();
    event_desc_t desc;
    desc.event_id = EventIdWidth'($urandom);
    desc.resync   = 1'b0;
    foreach (desc.link_status[i]) desc.link_status[i] = link_status_e'($urandom_range(6));
    return desc;
  endfunction

  function automatic assoc_event new_event();
    assoc_event ev = new(next_id, slot_index % StoreSlots);
    next_id++;
    slot_index++;
    return ev;
  endfunction

  function automatic void schedule(assoc_event ev, int start);
    plan.push_back(ev);
    plan_start.push_back(start);
  endfunction

  function automatic int last_start();
    if (plan_start.size() == 0) return cycle + 4;
    return plan_start[plan_start.size()-1];
  endfunction

  function automatic assoc_record find_record(logic parity, int at, bit flags);
    foreach (records[parity][i]) begin
      if (flags ? records[parity][i].flags_cover(at) : records[parity][i].covers(at)) begin
        return records[parity][i];
      end
    end
    return null;
  endfunction

  function automatic string show(assoc_cand_t cand);
    string text;
    text = $sformatf(
        "bin v%0d r%0d c%0d m%h n%0d",
        cand.bin.valid,
        cand.bin.row,
        cand.bin.col,
        cand.bin.mask,
        cand.bin.count
    );
    for (int layer = 0; layer < NumLayers; layer++) begin
      for (int slot = 0; slot < StubsPerLayer; slot++) begin
        assoc_stub_t stub = cand.stubs[layer][slot];
        if (stub != '0) begin
          text = {
            text,
            $sformatf(" L%0d.%0d:v%0d y%0d z%0d", layer, slot, stub.valid, stub.residual, stub.z)
          };
        end
      end
    end
    return text;
  endfunction

  function automatic void retire(assoc_record rec);
    if (!rec.flushed && rec.seen != '1) $fatal(1, "event %0d not fully read", rec.ev.id);
    if (!rec.flushed) events_checked++;
  endfunction

  // drive one cycle, inputs set at the falling edge
  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog at cycle %0d", cycle);

    // check the read issued last cycle
    if (pending_read) begin
      assoc_record rec = find_record(pending_parity, pending_cycle, 0);
      pending_read = 0;
      if (rec != null) begin
        if (sector_line_rd_data !== rec.expected[pending_cand]) begin
          $display("cycle %0d event %0d parity %0d cand %0d", pending_cycle, rec.ev.id,
                   pending_parity, pending_cand);
          $display("  seen     %s", show(sector_line_rd_data));
          $display("  expected %s", show(rec.expected[pending_cand]));
          $fatal(1, "candidate-stub buffer mismatch");
        end
        rec.seen[pending_cand] = 1'b1;
        compares++;
        for (int layer = 0; layer < NumLayers; layer++) begin
          for (int slot = 0; slot < StubsPerLayer; slot++) begin
            assoc_stub_t stub = rec.expected[pending_cand].stubs[layer][slot];
            kept_stubs += int'(stub.valid);
          end
        end
      end
    end

    // flags of both parities
    for (int parity = 0; parity < 2; parity++) begin
      assoc_record rec = find_record(1'(parity), cycle, 1);
      if (rec != null) begin
        if (sector_merge_flags[parity] !== rec.ev.flags) begin
          $fatal(1, "cycle %0d parity %0d flags %b expected %b", cycle, parity,
                 sector_merge_flags[parity], rec.ev.flags);
        end
        flag_compares++;
      end
    end

    // schedule
    sched_assoc = '0;
    flush_i = 1'b0;
    foreach (peak_assoc_list[parity, k]) peak_assoc_list[parity][k] = candidate_t'($urandom);
    peak_assoc_flags = 4'($urandom);
    if (cycle > hold_until) begin
      sched_assoc_cfg  = junk_cfg();
      sched_assoc_desc = junk_desc();
    end
    if (plan.size() > 0 && plan_start[0] == cycle) begin
      assoc_event ev = plan.pop_front();
      assoc_record rec;
      logic parity = ev.index[0];
      void'(plan_start.pop_front());
      sched_assoc = '{start: 1'b1, index: ev.index};
      sched_assoc_cfg = junk_cfg();
      sched_assoc_cfg.k_field = ev.k_field;
      foreach (ev.status[i]) sched_assoc_desc.link_status[i] = ev.status[i];
      hold_until = cycle + Reads - 1;
      foreach (ev.cands[k]) peak_assoc_list[parity][k] = ev.cands[k];
      peak_assoc_flags[parity] = ev.flags;
      for (int i = 0; i < Reads; i++) begin
        for (int lane = 0; lane < 2; lane++) begin
          store_mem[lane][int'(ev.index)*Reads+i] = ev.stubs[i][lane];
        end
      end
      foreach (records[parity][i]) begin
        if (records[parity][i].stop < 0) records[parity][i].stop = cycle + LatAssoc;
      end
      rec = new(ev, cycle);
      records[parity].push_back(rec);
      while (records[parity].size() > 3) retire(records[parity].pop_front());
      focus = rec;
    end

    // reads, every candidate of the newest complete event in order, else random
    line_sector_rd_parity = 1'($urandom);
    line_sector_rd_cand   = 4'($urandom);
    for (int parity = 0; parity < 2; parity++) begin
      foreach (records[parity][i]) begin
        int offset = cycle - records[parity][i].start - BufferReady;
        if (offset >= 0 && offset < NumCands && !records[parity][i].flushed) begin
          line_sector_rd_parity = 1'(parity);
          line_sector_rd_cand   = 4'(offset);
        end
      end
    end
    pending_read   = 1;
    pending_parity = line_sector_rd_parity;
    pending_cand   = line_sector_rd_cand;
    pending_cycle  = cycle;
  endtask

  // flush in mid-association, drops every record not yet complete
  task automatic flush_now();
    @(negedge clk);
    cycle++;
    flush_i = 1'b1;
    sched_assoc = '0;
    pending_read = 0;
    for (int parity = 0; parity < 2; parity++) begin
      foreach (records[parity][i]) begin
        if (cycle < records[parity][i].start + BufferReady) records[parity][i].flushed = 1;
      end
    end
  endtask

  task automatic run_until_idle();
    int stop = last_start() + 2 * Period + BufferReady + NumCands;
    while (plan.size() > 0 || cycle < stop) step();
  endtask

  task automatic expect_slot(assoc_event ev, int cand, int layer, int slot, sector_stub_t stub,
                             string what);
    assoc_cand_t expected[NumCands];
    assoc_model::predict(ev, expected);
    if (stub.valid) begin
      if (!expected[cand].stubs[layer][slot].valid || expected[cand].stubs[layer][slot].z !== stub.z)
        $fatal(1, "directed setup: %s", what);
    end else if (expected[cand].stubs[layer][slot].valid) begin
      $fatal(1, "directed setup: %s", what);
    end
  endtask

  function automatic assoc_event directed_base();
    assoc_event ev = new_event();
    ev.k_field = 16'd7000;
    foreach (ev.cands[k]) ev.cands[k] = ev.random_cand();
    for (int i = 0; i < Reads; i++) begin
      for (int lane = 0; lane < 2; lane++) begin
        ev.stubs[i][lane] = ev.random_stub();
        ev.stubs[i][lane].valid = 1'b0;
      end
    end
    return ev;
  endfunction

  // noise stub on the same layer and bin, then a third stub that is dropped
  task automatic test_same_bin();
    assoc_event   ev = directed_base();
    sector_stub_t noise;
    sector_stub_t truth;
    sector_stub_t third;
    noise = ev.member_stub(ev.cands[0], 2);
    truth = ev.member_stub(ev.cands[0], 2);
    third = ev.member_stub(ev.cands[0], 2);
    ev.stubs[3][1] = noise;
    ev.stubs[5][0] = truth;
    ev.stubs[20][1] = third;
    ev.stubs[8][0] = ev.member_stub(ev.cands[0], 5);
    expect_slot(ev, 0, 2, 0, noise, "noise stub first");
    expect_slot(ev, 0, 2, 1, truth, "true stub second");
    schedule(ev, last_start() + Period);
    run_until_idle();
  endtask

  // both lanes of one cycle on one layer, empty and half-full layer
  task automatic test_both_lanes();
    assoc_event   ev = directed_base();
    sector_stub_t first;
    sector_stub_t lane0;
    sector_stub_t lane1;
    lane0 = ev.member_stub(ev.cands[4], 1);
    lane1 = ev.member_stub(ev.cands[4], 1);
    ev.stubs[6][0] = lane0;
    ev.stubs[6][1] = lane1;
    expect_slot(ev, 4, 1, 0, lane0, "lane 0 ahead");
    expect_slot(ev, 4, 1, 1, lane1, "lane 1 behind");
    first = ev.member_stub(ev.cands[7], 3);
    lane0 = ev.member_stub(ev.cands[7], 3);
    lane1 = ev.member_stub(ev.cands[7], 3);
    ev.stubs[2][1] = first;
    ev.stubs[9][0] = lane0;
    ev.stubs[9][1] = lane1;
    expect_slot(ev, 7, 3, 1, lane0, "lane 0 takes the last slot");
    schedule(ev, last_start() + Period);
    run_until_idle();
  endtask

  // member stubs of links whose status is not good
  task automatic test_link_status();
    assoc_event ev = directed_base();
    int i = 0;
    for (int link = 0; link < NumLinks; link++) begin
      ev.status[link] = link_status_e'(link % 7);
    end
    for (int link = 0; link < NumLinks; link++) begin
      sector_stub_t stub = ev.member_stub(ev.cands[link%NumCands], link % NumLayers);
      stub.link = LinkIdWidth'(link);
      ev.stubs[i][link%2] = stub;
      i += link % 2;
      if (ev.status[link] != LinkGood) stub.valid = 1'b0;
      expect_slot(ev, link % NumCands, link % NumLayers, 0, stub, "link status");
    end
    schedule(ev, last_start() + Period);
    run_until_idle();
  endtask

  // one stub on all 16 candidates
  task automatic test_all_candidates();
    assoc_event ev = directed_base();
    sector_stub_t stub;
    int row;
    int residual;
    stub = ev.random_stub();
    stub.radius = 12'd400;
    stub.phi = 15'sd100;
    stub.col_lo = 5'd0;
    stub.col_hi = 5'd31;
    stub.layer = 3'd6;
    for (int k = 0; k < NumCands; k++) begin
      if (!assoc_model::bin_row(stub, ev.k_field, 8 + k, row, residual)) $fatal(1, "setup");
      ev.cands[k] = '{valid: 1'b1, row: 5'(row), col: 5'(8 + k), mask: 7'h7f, count: 3'd7};
    end
    ev.stubs[0][0] = stub;
    ev.stubs[35][1] = stub;
    ev.stubs[35][1].layer = 3'd0;
    for (int k = 0; k < NumCands; k++) begin
      expect_slot(ev, k, 6, 0, ev.stubs[0][0], "all candidates");
      expect_slot(ev, k, 0, 0, ev.stubs[35][1], "last read");
    end
    schedule(ev, last_start() + Period);
    run_until_idle();
  endtask

  // full list with the overflow flag
  task automatic test_overflow();
    assoc_event ev = new_event();
    ev.randomize_all(NumCands, 70, 0);
    ev.flags = '{truncated: 1'b0, overflow: 1'b1};
    schedule(ev, last_start() + Period);
    ev = new_event();
    ev.randomize_all(NumCands, 70, 0);
    ev.flags = '{truncated: 1'b1, overflow: 1'b1};
    schedule(ev, last_start() + Period);
    run_until_idle();
  endtask

  // consecutive events with disjoint candidates, every stub a member of its own event
  task automatic test_consecutive();
    for (int n = 0; n < 4; n++) begin
      assoc_event ev = new_event();
      ev.randomize_all(NumCands, 100, 0);
      for (int k = 0; k < NumCands; k++) begin
        ev.cands[k].row = 5'(2 * k + n % 2);
        ev.cands[k].col = 5'(n * 8 + k % 8);
      end
      for (int i = 0; i < Reads; i++) begin
        for (int lane = 0; lane < 2; lane++) begin
          ev.stubs[i][lane] =
              ev.member_stub(ev.cands[$urandom_range(NumCands-1)], $urandom_range(NumLayers - 1));
        end
      end
      schedule(ev, last_start() + Period);
    end
    run_until_idle();
  endtask

  // back-to-back events, both buffers in use
  task automatic test_random(int events, int gap_percent);
    for (int n = 0; n < events; n++) begin
      assoc_event ev = new_event();
      int gap = Period;
      ev.randomize_all($urandom_range(NumCands), $urandom_range(90, 20), $urandom_range(30));
      if ($urandom_range(99) < gap_percent) gap += $urandom_range(3 * Period);
      schedule(ev, last_start() + gap);
    end
    run_until_idle();
  endtask

  // flush in mid-association, then traffic again
  task automatic test_flush();
    assoc_event ev;
    for (int n = 0; n < 3; n++) begin
      ev = new_event();
      ev.randomize_all(NumCands, 60, 10);
      schedule(ev, last_start() + Period);
    end
    while (plan.size() > 0) step();
    repeat (20) step();
    flush_now();
    repeat (3 * Period) step();
    test_random(4, 0);
  endtask

  task automatic reset_now(int cycles);
    rst_ni = 1'b0;
    for (int parity = 0; parity < 2; parity++) begin
      foreach (records[parity][i]) records[parity][i].flushed = 1;
    end
    repeat (cycles) step();
    rst_ni = 1'b1;
  endtask

  initial begin
    rst_ni = 1'b0;
    flush_i = 1'b0;
    sched_assoc = '0;
    sched_assoc_cfg = junk_cfg();
    sched_assoc_desc = junk_desc();
    line_sector_rd_parity = 1'b0;
    line_sector_rd_cand = '0;
    foreach (store_mem[lane, i]) store_mem[lane][i] = '0;
    repeat (3) step();
    rst_ni = 1'b1;
    repeat (2) step();

    test_same_bin();
    test_both_lanes();
    test_link_status();
    test_all_candidates();
    test_overflow();
    test_consecutive();
    test_random(40, 0);
    test_random(20, 40);
    test_flush();
    reset_now(5);
    test_random(10, 0);

    for (int parity = 0; parity < 2; parity++) begin
      foreach (records[parity][i]) begin
        retire(records[parity][i]);
      end
    end
    $display(
        "associator: %0d of %0d events checked, %0d candidate reads, %0d stub slots, %0d flag checks",
        events_checked, next_id, compares, kept_stubs, flag_compares);
    if (events_checked < next_id - 8) $fatal(1, "too few events checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
