module tb_geom;
  import bht_pkg::*;
  import geom_tb_pkg::*;

  localparam int unsigned Pair = 3;
  localparam longint MaxCycles = 400000;

  logic clk;
  logic rst_ni;
  logic flush;
  sched_t sched_geom;
  cfg_t sched_geom_cfg;
  lane_slot_t lane;
  geom_stub_t stub_out;
  logic bend_drop;
  logic scrub;
  lut_req_t lut_req;
  logic lut_ack;
  logic lut_error;
  logic [WordWidth-1:0] lut_rdata;
  geom_ecc_t ecc;
  logic upset;

  bht_geom #(
      .PairIndex(Pair)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .flush_i             (flush),
      .sched_geom_i        (sched_geom),
      .sched_geom_cfg_i    (sched_geom_cfg),
      .align_geom_lane_i   (lane),
      .geom_dist_stub_o    (stub_out),
      .geom_reg_bend_drop_o(bend_drop),
      .reg_geom_scrub_i    (scrub),
      .reg_geom_lut_i      (lut_req),
      .geom_reg_lut_ack_o  (lut_ack),
      .geom_reg_lut_error_o(lut_error),
      .geom_reg_lut_rdata_o(lut_rdata),
      .geom_reg_ecc_o      (ecc),
      .geom_reg_upset_o    (upset)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // register file side: one request held until its ack
  class lut_agent;
    geom_model model;
    lut_req_t request;
    bit pending;
    bit served;
    longint serve_cycle;
    bit write_error_expected;
    bit read_due;
    longint read_cycle;
    entry_t read_expected;
    bit read_error_expected;
    bit hold_valid;
    entry_t hold_data;
    entry_t last_rdata;
    logic last_error;
    logic last_write_error;
    entry_t golden[LutDepth];
    entry_t posted_data;
    int posted_flips;
    int foreign_cycles;
    int acks;
    int errors;

    function new(geom_model reference);
      model = reference;
      foreach (golden[i]) golden[i] = '0;
      acks   = 0;
      errors = 0;
      reset_state();
    endfunction

    function void reset_state();
      request = '0;
      pending = 1'b0;
      served = 1'b0;
      read_due = 1'b0;
      hold_valid = 1'b0;
      foreign_cycles = 0;
    endfunction

    // flip is applied to the code word the register file would send
    function void post(bit write, int index, entry_t data, code_t flip = '0);
      request = '{
          req: 1'b1,
          write: write,
          pair: LutPairWidth'(Pair),
          index: LutIndexWidth'(index),
          wcode: encode(data) ^ flip
      };
      posted_data = data;
      posted_flips = $countones(flip);
      pending = 1'b1;
      served = 1'b0;
    endfunction

    // a request for another pair, withdrawn after a while
    function void post_foreign();
      int pair;
      do pair = int'($urandom_range(0, NumPairs - 1)); while (pair == Pair);
      request = '{
          req: 1'b1,
          write: 1'($urandom),
          pair: LutPairWidth'(pair),
          index: LutIndexWidth'($urandom),
          wcode: CodeWidth'({$urandom, $urandom, $urandom})
      };
      foreign_cycles = int'($urandom_range(1, 40));
    endfunction

    function bit wants();
      return pending && !served;
    endfunction

    // the access takes table cycle now
    function void serve(longint now);
      served = 1'b1;
      serve_cycle = now;
      if (request.write) begin
        write_error_expected = model.apb_write(now, int'(request.index), request.wcode);
        if (posted_flips <= 1) golden[request.index] = posted_data;
      end else begin
        table_read_t item = model.read(now, FromApb, int'(request.index));
        read_due = 1'b1;
        read_cycle = now + 3;
        read_expected = item.entry;
        read_error_expected = item.outcome == ReadUncorrectable;
        hold_valid = 1'b0;
      end
    endfunction

    // ack at f + 1 with the write error, read data and error at f + 3, read data held after
    function void check(longint now, logic ack, logic error, logic [WordWidth-1:0] rdata);
      bit expected;
      expected = pending && served && now == serve_cycle + 1;
      if (ack !== expected) $fatal(1, "cycle %0d: ack %b, expected %b", now, ack, expected);
      if (expected) begin
        if (request.write && error !== write_error_expected) begin
          $fatal(1, "cycle %0d: write of entry %0d ends with error %b, expected %b", now,
                 request.index, error, write_error_expected);
        end
        if (request.write) last_write_error = error;
        if (request.write && write_error_expected) errors++;
        pending = 1'b0;
        acks++;
      end
      if (read_due && now == read_cycle) begin
        if (error !== read_error_expected) begin
          $fatal(1, "cycle %0d: read of entry %0d ends with error %b, expected %b", now,
                 request.index, error, read_error_expected);
        end
        if (!read_error_expected && rdata !== read_expected) begin
          $fatal(1, "cycle %0d: read gave %h, expected %h", now, rdata, read_expected);
        end
        if (read_error_expected) errors++;
        last_rdata = rdata;
        last_error = error;
        hold_valid = !read_error_expected;
        hold_data  = read_expected;
        read_due   = 1'b0;
      end else if (hold_valid && rdata !== hold_data) begin
        $fatal(1, "cycle %0d: read data changed to %h before the next read, held %h", now, rdata,
               hold_data);
      end
    endfunction

    // request as seen by the unit in the next cycle
    function void advance();
      if (foreign_cycles > 0) begin
        foreign_cycles--;
        if (foreign_cycles == 0) request = '0;
      end else if (!pending) begin
        request = '0;
      end
    endfunction

    function bit idle();
      return !pending && !read_due && foreign_cycles == 0;
    endfunction
  endclass

  typedef struct {
    int index;
    code_t mask;
  } entry_upset_t;

  // wrapper 0 is the write-back valid bit, 1 its index
  typedef struct {
    int wrapper;
    int copy;
    int position;
  } copy_upset_t;

  // a table write in the cycle in which rst_ni falls, which may or may not be done
  typedef struct {
    bit valid;
    bit apb;
    int index;
    code_t old_code;
    code_t new_code;
    entry_t old_golden;
  } reset_write_t;

  geom_model model;
  lut_agent agent;
  geom_expect_t expected[$];
  longint cycle;
  int stubs_checked;
  int drops_checked;
  int table_drops_checked;
  int bend_tol;
  bit scrub_enable;
  entry_upset_t entry_upsets[$];
  copy_upset_t copy_upsets[$];
  bit upset_due[longint];
  int entry_upset_count;
  int copy_upset_count;
  int seen_corrected;
  int seen_uncorrectable;
  int seen_sweep;
  longint last_sweep;

  // stimulus of the next cycle
  bit next_slot;
  bit next_start;
  bit next_flush;
  bit next_reset;
  int next_reset_offset;
  int next_tol;
  lane_slot_t next_lane;

  // reset timing
  bit reset_before;
  int fall_offset;
  int reset_falls;
  reset_write_t reset_write;
  int reset_writes;
  int reset_writes_done;

  function automatic code_t dut_code(int index);
    return u_dut.u_lut.g_flop.mem_q[index];
  endfunction

  // the table as written up to the previous cycle
  function automatic void compare_table();
    for (int i = 0; i < LutDepth; i++) begin
      if (reset_write.valid && i == reset_write.index) continue;
      if (model.known[i] && dut_code(i) !== model.table_code[i]) begin
        $fatal(1, "cycle %0d: entry %0d holds %h, expected %h", cycle, i, dut_code(i),
               model.table_code[i]);
      end
    end
  endfunction

  function automatic void flip_copy(copy_upset_t item);
    case ({
      item.wrapper[0], item.copy[1:0]
    })
      3'b000: u_dut.u_tmr_writeback_valid.copy0_q[0] = ~u_dut.u_tmr_writeback_valid.copy0_q[0];
      3'b001: u_dut.u_tmr_writeback_valid.copy1_q[0] = ~u_dut.u_tmr_writeback_valid.copy1_q[0];
      3'b010: u_dut.u_tmr_writeback_valid.copy2_q[0] = ~u_dut.u_tmr_writeback_valid.copy2_q[0];
      3'b100:
      u_dut.u_tmr_writeback_index.copy0_q[item.position] =
          ~u_dut.u_tmr_writeback_index.copy0_q[item.position];
      3'b101:
      u_dut.u_tmr_writeback_index.copy1_q[item.position] =
          ~u_dut.u_tmr_writeback_index.copy1_q[item.position];
      default:
      u_dut.u_tmr_writeback_index.copy2_q[item.position] =
          ~u_dut.u_tmr_writeback_index.copy2_q[item.position];
    endcase
  endfunction

  // upsets land at the start of a cycle, so that cycle's read sees them
  function automatic void apply_upsets();
    foreach (entry_upsets[i]) begin
      int index = entry_upsets[i].index;
      u_dut.u_lut.g_flop.mem_q[index] = u_dut.u_lut.g_flop.mem_q[index] ^ entry_upsets[i].mask;
      model.table_code[index] ^= entry_upsets[i].mask;
      if (reset_write.valid && reset_write.index == index) begin
        reset_write.old_code ^= entry_upsets[i].mask;
        reset_write.new_code ^= entry_upsets[i].mask;
      end
      entry_upset_count++;
    end
    entry_upsets.delete();
    foreach (copy_upsets[i]) begin
      flip_copy(copy_upsets[i]);
      upset_due[cycle+1] = 1'b1;
      copy_upset_count++;
    end
    copy_upsets.delete();
  endfunction

  function automatic void upset_entry(int index, code_t mask);
    entry_upsets.push_back('{index: index, mask: mask});
  endfunction

  function automatic void upset_copy(int wrapper, int copy, int position);
    copy_upsets.push_back('{wrapper: wrapper, copy: copy, position: position});
  endfunction

  // the code word of an entry once the upsets waiting for the next cycle have landed
  function automatic code_t upset_code(int index);
    code_t code = model.table_code[index];
    foreach (entry_upsets[i]) if (entry_upsets[i].index == index) code ^= entry_upsets[i].mask;
    return code;
  endfunction

  function automatic code_t bit_mask(int position);
    return code_t'(1) << position;
  endfunction

  function automatic code_t two_bit_mask();
    int first = int'($urandom_range(0, CodeWidth - 1));
    int second;
    do second = int'($urandom_range(0, CodeWidth - 1)); while (second == first);
    return bit_mask(first) | bit_mask(second);
  endfunction

  function automatic bit looks_up(lane_slot_t value);
    return value.slot && value.valid && value.word.valid;
  endfunction

  // the table cycle: a lookup in a busy cycle, else APB, write-back, scrub read in that order
  function automatic void table_cycle(bit reset_fall);
    geom_stub_t stub;
    model.begin_cycle();
    if (lane.slot) begin
      if (looks_up(lane) && !flush && !reset_fall) begin
        geom_expect_t item;
        table_read_t  read;
        read = model.read(cycle, FromLookup, geom_model::lane_index(lane));
        item.cycle = cycle + LatGeom;
        item.table_drop = read.outcome == ReadUncorrectable;
        item.drop = !item.table_drop && !geom_model::transform(read.entry, lane, bend_tol, stub);
        item.stub = stub;
        expected.push_back(item);
      end
    end else if (agent.wants()) begin
      int index = int'(agent.request.index);
      code_t old_code = model.table_code[index];
      entry_t old_golden = agent.golden[index];
      agent.serve(cycle);
      if (reset_fall && agent.request.write && model.table_code[index] != old_code) begin
        reset_write = '{1'b1, 1'b1, index, old_code, model.table_code[index], old_golden};
      end
    end else if (model.writeback_valid) begin
      int index = model.writeback_index;
      code_t old_code = model.table_code[index];
      model.write_back(cycle);
      if (reset_fall) begin
        reset_write = '{1'b1, 1'b0, index, old_code, model.table_code[index], '0};
      end
    end else if (scrub) begin
      model.scrub(cycle);
    end
    model.end_cycle(cycle);
  endfunction

  // A write in the cycle of the fall is done whole or not at all, and no other entry changes,
  // which compare_table checks every cycle.
  function automatic void resolve_reset_write();
    int index = reset_write.index;
    reset_write.valid = 1'b0;
    reset_writes++;
    if (dut_code(index) === reset_write.new_code) begin
      reset_writes_done++;
    end else if (dut_code(index) === reset_write.old_code) begin
      model.table_code[index] = reset_write.old_code;
      if (reset_write.apb) agent.golden[index] = reset_write.old_golden;
    end else begin
      $fatal(1, "cycle %0d: entry %0d holds %h after a reset, neither its old %h nor its new %h",
             cycle, index, dut_code(index), reset_write.old_code, reset_write.new_code);
    end
  endfunction

  // rst_ni falls the given time after a rising edge, never on one
  initial
    forever begin
      @(posedge clk);
      if (fall_offset > 0) begin
        repeat (fall_offset) #1;
        fall_offset = 0;
        rst_ni = 1'b0;
      end
    end

  // Inputs change at the rising edge that starts their cycle. rst_ni falls inside the first
  // cycle of a reset, and rises at the edge after its last cycle, as the synchronizer releases it.
  task automatic step();
    lane_slot_t lane_value;
    sched_t sched_value;
    logic [7:0] tolerance_value;
    bit flush_error;
    bit reset_held = reset_before && next_reset;
    bit reset_fall = next_reset && !reset_before;

    agent.advance();
    lane_value = next_lane;
    lane_value.slot = next_slot;
    if (!next_slot) lane_value.valid = 1'b0;
    if (next_start) begin
      bend_tol    = (next_tol >= 0) ? next_tol : int'($urandom_range(0, 255));
      sched_value = '{start: 1'b1, index: 2'($urandom)};
    end else begin
      sched_value = '{start: 1'b0, index: 2'($urandom)};
    end
    tolerance_value = next_slot ? 8'(bend_tol) : 8'($urandom);

    // whether a stub beside a flush is read is left open, so it never meets an entry with an error
    flush_error = has_error(upset_code(geom_model::lane_index(lane_value)));
    if (next_flush && looks_up(lane_value) && flush_error) lane_value.word.valid = 1'b0;

    if (reset_fall) begin
      fall_offset = (next_reset_offset > 0) ? next_reset_offset : int'($urandom_range(1, 9));
      reset_falls++;
    end

    @(posedge clk);
    lane <= lane_value;
    sched_geom <= sched_value;
    sched_geom_cfg.bend_tol <= tolerance_value;
    flush <= next_flush;
    scrub <= scrub_enable;
    lut_req <= agent.request;
    if (!next_reset) rst_ni <= 1'b1;

    #1;
    cycle++;
    if (reset_write.valid && !next_reset) resolve_reset_write();
    compare_table();
    apply_upsets();

    // the table access of the cycle in which rst_ni falls is done as usual, and its lookups and
    // every stub still inside the unit are dropped
    if (reset_fall) begin
      geom_expect_t kept[$];
      foreach (expected[i]) if (expected[i].cycle < cycle) kept.push_back(expected[i]);
      expected = kept;
    end
    if (!reset_held) table_cycle(reset_fall);

    // a flush drops every stub still inside the unit
    if (flush) begin
      geom_expect_t kept[$];
      foreach (expected[i]) if (expected[i].cycle <= cycle) kept.push_back(expected[i]);
      expected = kept;
    end

    // outputs of the cycle of the fall are left open
    @(negedge clk);
    if (!reset_fall) begin
      check_outputs();
      agent.check(cycle, lut_ack, lut_error, lut_rdata);
      check_pulses();
    end

    // the edge that ends a reset cycle clears the write-back, the scrub pointer and SCRUB
    if (next_reset) begin
      model.reset_state();
      agent.reset_state();
      upset_due.delete();
      scrub_enable = 1'b0;
    end
    reset_before = next_reset;

    next_slot = 1'b0;
    next_start = 1'b0;
    next_flush = 1'b0;
    next_reset = 1'b0;
    next_reset_offset = 0;
    next_tol = -1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: cycle %0d", cycle);
  endtask

  function automatic void check_outputs();
    if (expected.size() != 0 && expected[0].cycle == cycle) begin
      geom_expect_t item = expected.pop_front();
      if (item.table_drop) begin
        if (ecc.drop !== 1'b1 || bend_drop !== 1'b0 || stub_out.valid !== 1'b0) begin
          $fatal(1, "cycle %0d: expected a table drop, seen table drop %b bend drop %b valid %b",
                 cycle, ecc.drop, bend_drop, stub_out.valid);
        end
        table_drops_checked++;
      end else if (item.drop) begin
        if (bend_drop !== 1'b1 || stub_out.valid !== 1'b0 || ecc.drop !== 1'b0) begin
          $fatal(1, "cycle %0d: expected a bend-filter drop, seen drop %b valid %b table drop %b",
                 cycle, bend_drop, stub_out.valid, ecc.drop);
        end
        drops_checked++;
      end else begin
        if (bend_drop !== 1'b0 || ecc.drop !== 1'b0 || stub_out !== item.stub) begin
          $fatal(1, "cycle %0d: stub %p drop %b table drop %b, expected %p", cycle, stub_out,
                 bend_drop, ecc.drop, item.stub);
        end
        stubs_checked++;
      end
    end else if (stub_out.valid !== 1'b0 || bend_drop !== 1'b0 || ecc.drop !== 1'b0) begin
      $fatal(1, "cycle %0d: output without a lookup %0d cycles earlier", cycle, LatGeom);
    end
  endfunction

  // a pulse matches the oldest expected one of its kind whose window holds this cycle
  function automatic void match_pulse(pulse_e kind, int index);
    foreach (model.pulses[i]) begin
      if (model.pulses[i].kind == kind && (kind != PulseUncorrectable ||
          model.pulses[i].index == index) && model.pulses[i].cycle <= cycle &&
          cycle <= model.pulses[i].cycle + PulseWindow) begin
        model.pulses.delete(i);
        return;
      end
    end
    $fatal(1, "cycle %0d: unexpected %s pulse, index %0d", cycle, kind.name(), index);
  endfunction

  function automatic void check_pulses();
    if ($isunknown({ecc.corrected, ecc.uncorrectable, ecc.sweep, upset})) begin
      $fatal(1, "cycle %0d: unknown pulse, corrected %b uncorrectable %b sweep %b upset %b", cycle,
             ecc.corrected, ecc.uncorrectable, ecc.sweep, upset);
    end
    if (ecc.corrected) begin
      match_pulse(PulseCorrected, -1);
      seen_corrected++;
    end
    if (ecc.uncorrectable) begin
      match_pulse(PulseUncorrectable, int'(ecc.index));
      seen_uncorrectable++;
    end
    if (ecc.sweep) begin
      match_pulse(PulseSweep, -1);
      seen_sweep++;
      last_sweep = cycle;
    end
    foreach (model.pulses[i]) begin
      if (model.pulses[i].cycle + PulseWindow <= cycle) begin
        $fatal(1, "cycle %0d: no %s pulse for table cycle %0d, index %0d", cycle,
               model.pulses[i].kind.name(), model.pulses[i].cycle, model.pulses[i].index);
      end
    end

    if (upset !== upset_due.exists(cycle)) begin
      $fatal(1, "cycle %0d: upset output %b, expected %0d", cycle, upset, upset_due.exists(cycle));
    end
    if (upset_due.exists(cycle)) upset_due.delete(cycle);
  endfunction

  function automatic lane_slot_t random_lane(int module_limit);
    lane_slot_t value;
    value.slot = 1'b1;
    value.valid = 1'($urandom_range(0, 7) != 0);
    value.link = LinkIdWidth'(2 * Pair + $urandom_range(0, 1));
    value.index = SlotIndexWidth'($urandom_range(StubsPerFrame - 1));
    value.word = stub_word_t'({$urandom, $urandom});
    value.word.valid = 1'($urandom_range(0, 7) != 0);
    value.word.module_id = 7'($urandom_range(0, module_limit));
    return value;
  endfunction

  function automatic lane_slot_t lane_for(int index);
    lane_slot_t value = random_lane(127);
    value.valid = 1'b1;
    value.word.valid = 1'b1;
    value.link = LinkIdWidth'(2 * Pair + index / 128);
    value.word.module_id = 7'(index % 128);
    return value;
  endfunction

  function automatic lane_slot_t empty_lane();
    lane_slot_t value = random_lane(127);
    value.valid = 1'b0;
    return value;
  endfunction

  function automatic logic [WordWidth-1:0] random_entry();
    logic [WordWidth-1:0] entry;
    entry = {$urandom, $urandom};
    entry[63] = ($urandom_range(0, 9) != 0);
    if ($urandom_range(0, 9) == 0) entry[62:60] = 3'd7;
    return entry;
  endfunction

  // a random APB access of this pair or another
  function automatic void random_access(int module_limit, bit code_errors);
    int index = 128 * int'($urandom_range(0, 1)) + int'($urandom_range(0, module_limit));
    code_t flip = '0;
    if (code_errors) begin
      case ($urandom_range(
          0, 19
      ))
        0, 1: flip = bit_mask(int'($urandom_range(0, CodeWidth - 1)));
        2: flip = two_bit_mask();
        default: flip = '0;
      endcase
    end
    case ($urandom_range(
        0, 3
    ))
      0: agent.post_foreign();
      1: agent.post(1'b0, index, '0);
      default: agent.post(1'b1, index, random_entry(), flip);
    endcase
  endfunction

  // one period of lane traffic as the aligner delivers it
  task automatic run_period(int stub_percent, int module_limit, bit accesses = 1'b1);
    for (int offset = 0; offset < Period; offset++) begin
      next_slot  = offset < StubCycles;
      next_start = offset == 0;
      next_lane  = random_lane(module_limit);
      if ($urandom_range(1, 100) > stub_percent) next_lane.valid = 1'b0;
      if (accesses && agent.idle() && $urandom_range(0, 11) == 0) random_access(module_limit, 1'b0);
      step();
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  task automatic wait_for_agent();
    while (!agent.idle()) step();
    step();
  endtask

  task automatic write_entry(int index, entry_t value, code_t flip = '0);
    agent.post(1'b1, index, value, flip);
    wait_for_agent();
  endtask

  task automatic read_entry(int index);
    agent.post(1'b0, index, '0);
    wait_for_agent();
  endtask

  // lane defaults of one cycle of an event period, no stub
  function automatic void event_cycle(int offset);
    next_slot  = offset < StubCycles;
    next_start = offset == 0;
    next_lane  = empty_lane();
  endfunction

  function automatic void expect_clean(int index, string where);
    if (dut_code(index) !== encode(agent.golden[index])) begin
      $fatal(1, "%s: entry %0d holds %h, expected %h", where, index, dut_code(index), encode(
             agent.golden[index]));
    end
  endfunction

  function automatic void expect_error(int index, string where);
    if (!has_error(dut_code(index))) begin
      $fatal(1, "%s: entry %0d holds %h without the error", where, index, dut_code(index));
    end
  endfunction

  function automatic void expect_count(string what, int seen, int wanted);
    if (seen != wanted)
      $fatal(1, "cycle %0d: %0d %s pulses, expected %0d", cycle, seen, what, wanted);
  endfunction

  // steer the scrubber so that its next read is entry index, with scrub left off
  task automatic park_scrubber(int index);
    wait_for_agent();
    scrub_enable = 1'b1;
    while (model.scrub_pointer != index || model.writeback_valid) step();
    scrub_enable = 1'b0;
  endtask

  // hand-computed entries: phi wrap, z below zero and wrapped, clipped columns, bend filter
  task automatic test_arithmetic();
    arith_case_t cases [6];
    geom_entry_t entry;

    entry = '{
        enable: 1'b1,
        layer: 3'd3,
        radius: 12'd1000,
        phi_origin: 14'd16000,
        phi_pitch: 8'd255,
        z_origin: -14'sd8000,
        z_pitch: 6'd63,
        bend_scale: -6'sd32
    };
    cases[0] = '{133, entry, 1023, 31, -16, 255, 1'b1, 15920, -6047, 24, 31};
    cases[1] = '{133, entry, 1023, 31, -16, 0, 1'b0, 0, 0, 0, 0};
    entry = '{
        enable: 1'b1,
        layer: 3'd0,
        radius: 12'd400,
        phi_origin: 14'd10,
        phi_pitch: 8'd16,
        z_origin: 14'sd8000,
        z_pitch: 6'd63,
        bend_scale: 6'sd31
    };
    cases[2] = '{7, entry, 100, 31, -16, 100, 1'b1, 110, -6431, 0, 3};
    entry.enable = 1'b0;
    cases[3] = '{8, entry, 0, 0, 0, 200, 1'b0, 0, 0, 0, 0};
    entry.enable = 1'b1;
    entry.layer = 3'd7;
    cases[4] = '{9, entry, 0, 0, 0, 200, 1'b0, 0, 0, 0, 0};
    entry.layer = 3'd6;
    entry.bend_scale = 6'sd1;
    cases[5] = '{10, entry, 0, 0, 1, 0, 1'b0, 0, 0, 0, 0};

    foreach (cases[i]) begin
      agent.post(1'b1, cases[i].index, cases[i].entry);
      wait_for_agent();
    end

    foreach (cases[i]) begin
      lane_slot_t value;
      geom_stub_t stub;
      bit kept;
      value = '{
          slot: 1'b1,
          valid: 1'b1,
          link: LinkIdWidth'(2 * Pair + cases[i].index / 128),
          index: '0,
          word: '0
      };
      value.word.valid = 1'b1;
      value.word.module_id = 7'(cases[i].index % 128);
      value.word.strip = 10'(cases[i].strip);
      value.word.column = 5'(cases[i].column);
      value.word.bend = 5'(cases[i].bend);
      kept = model.lookup(value, cases[i].tolerance, stub);
      if (kept != cases[i].kept || (kept && (int'(stub.phi) != cases[i].phi ||
          int'(stub.z) != cases[i].z || int'(stub.col_lo) != cases[i].col_lo ||
          int'(stub.col_hi) != cases[i].col_hi))) begin
        $fatal(1, "arithmetic case %0d: model gives kept %b phi %0d z %0d columns %0d to %0d", i,
               kept, stub.phi, $signed(stub.z), stub.col_lo, stub.col_hi);
      end

      next_slot  = 1'b1;
      next_start = 1'b1;
      next_lane  = value;
      next_tol   = cases[i].tolerance;
      step();
      idle(LatGeom + 2);
    end
  endtask

  // a request raised inside the stub cycles waits for the first free cycle
  task automatic test_access_timing();
    for (int round = 0; round < 8; round++) begin
      for (int offset = 0; offset < Period; offset++) begin
        next_slot  = offset < StubCycles;
        next_start = offset == 0;
        next_lane  = random_lane(3);
        if (offset == 4 * round + 1)
          agent.post(1'b1, 128 * (round % 2) + round % 4, random_entry());
        if (offset == 4 * round + 3 && agent.idle()) agent.post(1'b0, round % 4, '0);
        step();
      end
    end
    wait_for_agent();
  endtask

  // Table accesses at the edges of the free cycles: a write served in the first free cycle
  // just after a lookup of its entry, and a write or a read served in the last free cycle,
  // whose acknowledge cycle carries a lookup of the same entry. Half of the accesses in the
  // last free cycle meet a flush.
  task automatic test_table_edges();
    for (int round = 0; round <= 8; round++) begin
      int entry = 128 * (round % 2) + round % 4;
      for (int offset = 0; offset < Period; offset++) begin
        next_slot  = offset < StubCycles && round < 8;
        next_start = offset == 0;
        next_lane  = random_lane(3);
        if (offset == 0 || offset == StubCycles - 1) begin
          next_lane.valid = 1'b1;
          next_lane.word.valid = 1'b1;
          next_lane.link = LinkIdWidth'(2 * Pair + entry / 128);
          next_lane.word.module_id = 7'(entry % 128);
        end
        if (round < 8) begin
          if (offset == StubCycles - 1) agent.post(1'b1, entry, random_entry());
          if (offset == Period - 1) begin
            if (!agent.idle()) $fatal(1, "table edge round %0d: access still pending", round);
            agent.post(1'(round % 2), entry, random_entry());
            next_flush = round >= 4;
          end
        end
        step();
      end
    end
    wait_for_agent();
  endtask

  // a reset in the middle of the stub cycles, then a table read in the first cycle out of reset
  task automatic test_reset();
    wait_for_agent();
    for (int offset = 0; offset < Period; offset++) begin
      next_slot  = offset < StubCycles;
      next_start = offset == 0;
      next_lane  = random_lane(15);
      next_reset = offset >= 12 && offset < 15;
      step();
    end
    idle(2);
    for (int offset = 0; offset < StubCycles; offset++) begin
      next_slot  = 1'b1;
      next_start = offset == 0;
      next_lane  = random_lane(15);
      next_reset = offset < 2;
      if (offset == 2) agent.post(1'b0, 128 + 3, '0);
      step();
    end
    wait_for_agent();
    next_reset = 1'b1;
    step();
    agent.post(1'b0, 5, '0);
    wait_for_agent();
  endtask

  // every bit of a few entries, each found by two lookups of one event
  task automatic test_lookup_bits();
    int entries[3] = '{5, 128 + 9, 127};
    int corrected = seen_corrected;
    foreach (entries[e]) begin
      for (int position = 0; position < CodeWidth; position++) begin
        for (int offset = 0; offset < Period; offset++) begin
          event_cycle(offset);
          if (offset == 0) upset_entry(entries[e], bit_mask(position));
          if (offset == 6 || offset == 20) next_lane = lane_for(entries[e]);
          step();
        end
        expect_clean(entries[e], "lookup bits");
      end
    end
    idle(PulseWindow);
    expect_count("corrected", seen_corrected - corrected, 3 * CodeWidth);
  endtask

  // every bit of three entries far apart, each found by the scrubber while unlocked
  task automatic test_scrub_bits();
    int entries[3] = '{3, 100, 200};
    int corrected = seen_corrected;
    int sweeps = seen_sweep;
    scrub_enable = 1'b1;
    for (int position = 0; position < CodeWidth; position++) begin
      foreach (entries[e]) upset_entry(entries[e], bit_mask((position + 17 * e) % CodeWidth));
      idle(LutDepth + 14);
      foreach (entries[e]) expect_clean(entries[e], "scrub bits");
    end
    scrub_enable = 1'b0;
    idle(PulseWindow);
    expect_count("corrected", seen_corrected - corrected, 3 * CodeWidth);
    if (seen_sweep - sweeps < CodeWidth) begin
      $fatal(1, "scrub bits: %0d sweeps in %0d rounds", seen_sweep - sweeps, CodeWidth);
    end
  endtask

  // every bit of a few entries, each found by an APB read, one entry inside event traffic
  task automatic test_apb_bits();
    int entries[3] = '{7, 128 + 77, 255};
    int corrected = seen_corrected;
    foreach (entries[e]) begin
      for (int position = 0; position < CodeWidth; position++) begin
        if (e == 1) begin
          for (int offset = 0; offset < Period; offset++) begin
            event_cycle(offset);
            if (offset == 0) upset_entry(entries[e], bit_mask(position));
            if (offset == 2) agent.post(1'b0, entries[e], '0);
            step();
          end
          wait_for_agent();
        end else begin
          upset_entry(entries[e], bit_mask(position));
          step();
          read_entry(entries[e]);
        end
        step();
        if (agent.last_error !== 1'b0 || agent.last_rdata !== agent.golden[entries[e]]) begin
          $fatal(1, "apb bits: entry %0d bit %0d read %h error %b", entries[e], position,
                 agent.last_rdata, agent.last_error);
        end
        expect_clean(entries[e], "apb bits");
      end
    end
    idle(PulseWindow);
    expect_count("corrected", seen_corrected - corrected, 3 * CodeWidth);
  endtask

  // two wrong bits found by lookup, scrub and APB read, and code errors in APB write data
  task automatic test_double_bits();
    int entries[3] = '{12, 128 + 40, 128 + 127};
    code_t masks[$];
    masks.push_back(bit_mask(0) | bit_mask(1));
    masks.push_back(bit_mask(63) | bit_mask(64));
    masks.push_back(bit_mask(70) | bit_mask(71));
    repeat (5) masks.push_back(two_bit_mask());

    foreach (entries[e]) begin
      foreach (masks[m]) begin
        int found = seen_uncorrectable;
        int corrected = seen_corrected;
        int drops = table_drops_checked;

        for (int offset = 0; offset < Period; offset++) begin
          event_cycle(offset);
          if (offset == 0) upset_entry(entries[e], masks[m]);
          if (offset == 4 || offset == 20) next_lane = lane_for(entries[e]);
          step();
        end
        idle(PulseWindow);
        expect_count("uncorrectable", seen_uncorrectable - found, 2);
        expect_count("table drop", table_drops_checked - drops, 2);
        expect_error(entries[e], "double bits by lookup");

        scrub_enable = 1'b1;
        idle(LutDepth + 4);
        scrub_enable = 1'b0;
        idle(PulseWindow);
        if (seen_uncorrectable - found < 3) $fatal(1, "double bits: scrubber found nothing");

        found = seen_uncorrectable;
        read_entry(entries[e]);
        if (agent.last_error !== 1'b1) $fatal(1, "double bits: APB read without error");
        idle(PulseWindow);
        expect_count("uncorrectable", seen_uncorrectable - found, 1);
        expect_count("corrected", seen_corrected - corrected, 0);
        expect_error(entries[e], "double bits by APB");

        write_entry(entries[e], agent.golden[entries[e]]);
        expect_clean(entries[e], "double bits rewrite");
      end

      // write data with one wrong bit is corrected, with two it is refused
      write_entry(entries[e], random_entry(), bit_mask(int'($urandom_range(0, CodeWidth - 1))));
      expect_clean(entries[e], "write with one wrong bit");
      write_entry(entries[e], random_entry(), two_bit_mask());
      expect_clean(entries[e], "write with two wrong bits");
    end
  endtask

  // scattered single-bit upsets away from the traffic, all corrected within one sweep
  task automatic test_sweep();
    int upset_entries[$];
    int corrected = seen_corrected;
    int sweeps = seen_sweep;
    for (int index = 16; index < LutDepth; index += int'($urandom_range(5, 12))) begin
      if (index % 128 >= 16) upset_entries.push_back(index);
    end
    foreach (upset_entries[i]) begin
      upset_entry(upset_entries[i], bit_mask(int'($urandom_range(0, CodeWidth - 1))));
    end
    scrub_enable = 1'b1;
    repeat (64 + (upset_entries.size() + 3) / 4 + 2) run_period(100, 15, 1'b0);
    scrub_enable = 1'b0;
    idle(PulseWindow);
    foreach (upset_entries[i]) expect_clean(upset_entries[i], "sweep");
    expect_count("corrected", seen_corrected - corrected, upset_entries.size());
    if (seen_sweep == sweeps) $fatal(1, "sweep: no sweep pulse");
    $display("sweep: %0d entries corrected", upset_entries.size());
  endtask

  // an APB write to the entry of a pending write-back cancels it
  task automatic test_write_pending();
    int corrected = seen_corrected;
    entry_t value;
    for (int offset = 0; offset < Period; offset++) begin
      event_cycle(offset);
      if (offset == 0) upset_entry(11, bit_mask(30));
      if (offset == 8) next_lane = lane_for(11);
      if (offset == 12) agent.post(1'b1, 11, random_entry());
      step();
    end
    wait_for_agent();
    idle(PulseWindow);
    expect_clean(11, "write to pending entry");
    expect_count("corrected", seen_corrected - corrected, 0);

    // unlocked, the write takes the first cycle the write-back could take
    upset_entry(130, bit_mask(66));
    park_scrubber(130);
    scrub_enable = 1'b1;
    idle(3);
    scrub_enable = 1'b0;
    agent.post(1'b1, 130, random_entry());
    wait_for_agent();
    idle(PulseWindow);
    expect_clean(130, "write to pending entry, unlocked");
    expect_count("corrected", seen_corrected - corrected, 0);

    // a write refused for two wrong bits in its data cancels nothing
    for (int offset = 0; offset < Period; offset++) begin
      event_cycle(offset);
      if (offset == 0) upset_entry(13, bit_mask(31));
      if (offset == 8) next_lane = lane_for(13);
      if (offset == 12) agent.post(1'b1, 13, random_entry(), bit_mask(2) | bit_mask(40));
      step();
      if (offset == StubCycles + 1) expect_error(13, "refused write");
    end
    wait_for_agent();
    idle(PulseWindow);
    expect_clean(13, "refused write to pending entry");
    expect_count("corrected", seen_corrected - corrected, 1);
    if (agent.last_write_error !== 1'b1) $fatal(1, "refused write: no error");
  endtask

  // an APB write one or two cycles after a read of its entry
  task automatic test_write_in_decoder();
    int corrected = seen_corrected;
    for (int gap = 1; gap <= 2; gap++) begin
      for (int offset = 0; offset < Period; offset++) begin
        event_cycle(offset);
        if (offset == 0) upset_entry(128 + 20, bit_mask(5 + gap));
        if (offset == StubCycles - gap) next_lane = lane_for(128 + 20);
        if (offset == 20) agent.post(1'b1, 128 + 20, random_entry());
        step();
      end
      wait_for_agent();
      idle(PulseWindow);
      expect_clean(128 + 20, "write beside a lookup");
      expect_count("corrected", seen_corrected - corrected, 0);

      upset_entry(60, bit_mask(70 - gap));
      park_scrubber(60);
      scrub_enable = 1'b1;
      step();
      scrub_enable = 1'b0;
      if (gap == 2) step();
      agent.post(1'b1, 60, random_entry());
      wait_for_agent();
      idle(PulseWindow);
      expect_clean(60, "write beside a scrub read");
      expect_count("corrected", seen_corrected - corrected, 0);
    end
  endtask

  // APB access, write-back and scrub read in the same free cycles
  task automatic test_three_way();
    int corrected = seen_corrected;
    int sweeps = seen_sweep;
    entry_t value = random_entry();
    park_scrubber(LutDepth - 3);
    scrub_enable = 1'b1;
    for (int offset = 0; offset < Period; offset++) begin
      event_cycle(offset);
      if (offset == 0) upset_entry(2, bit_mask(41));
      if (offset == 10) next_lane = lane_for(2);
      if (offset == 20) agent.post(1'b1, 128 + 2, value);
      step();
      if (offset == StubCycles + 1) begin
        expect_clean(128 + 2, "APB first");
        expect_error(2, "write-back second");
      end
      if (offset == StubCycles + 2) expect_clean(2, "write-back second");
    end
    expect_count("sweep", seen_sweep - sweeps, 0);

    // entry 255 is read in the first free cycle of the next event
    for (int offset = 0; offset < Period; offset++) begin
      event_cycle(offset);
      step();
      if (offset == StubCycles - 1) expect_count("sweep", seen_sweep - sweeps, 0);
    end
    scrub_enable = 1'b0;
    idle(PulseWindow);
    expect_count("corrected", seen_corrected - corrected, 1);
    expect_count("sweep", seen_sweep - sweeps, 1);

    // unlocked: a scrub find, then an APB write in the cycle the write-back wanted
    corrected = seen_corrected;
    upset_entry(90, bit_mask(0));
    park_scrubber(90);
    scrub_enable = 1'b1;
    idle(3);
    agent.post(1'b1, 200, random_entry());
    step();
    expect_error(90, "unlocked APB first");
    step();
    expect_clean(200, "unlocked APB first");
    step();
    expect_clean(90, "unlocked write-back second");
    scrub_enable = 1'b0;
    wait_for_agent();
    idle(PulseWindow);
    expect_count("corrected", seen_corrected - corrected, 1);
  endtask

  // two or more finds of one entry at the end of an event, and an APB read beside a scrub read
  task automatic test_same_entry_finds();
    // stub cycles 29 and 31, then 30 and 31, then 28 to 31
    for (int k = 0; k < 3; k++) begin
      int corrected = seen_corrected;
      int first = (k == 0) ? StubCycles - 3 : (k == 1) ? StubCycles - 2 : StubCycles - 4;
      for (int offset = 0; offset < Period; offset++) begin
        event_cycle(offset);
        if (offset == 0) upset_entry(128 + 33, bit_mask(3 * k + 1));
        if (offset >= first && offset < StubCycles && !(k == 0 && offset == StubCycles - 2)) begin
          next_lane = lane_for(128 + 33);
        end
        step();
      end
      idle(PulseWindow);
      expect_clean(128 + 33, "finds of one entry");
      expect_count("corrected", seen_corrected - corrected, 1);
    end

    begin
      int corrected = seen_corrected;
      upset_entry(77, bit_mask(50));
      park_scrubber(77);
      scrub_enable = 1'b1;
      read_entry(77);
      scrub_enable = 1'b0;
      idle(PulseWindow);
      expect_clean(77, "APB read and scrub read of one entry");
      expect_count("corrected", seen_corrected - corrected, 1);
    end
  endtask

  // a find while a write-back of another entry is pending queues nothing
  task automatic test_find_while_pending();
    int corrected = seen_corrected;
    for (int offset = 0; offset < Period; offset++) begin
      event_cycle(offset);
      if (offset == 0) begin
        upset_entry(40, bit_mask(12));
        upset_entry(128 + 41, bit_mask(68));
      end
      if (offset == 5) next_lane = lane_for(40);
      if (offset == 10) next_lane = lane_for(128 + 41);
      step();
    end
    idle(PulseWindow);
    expect_clean(40, "first find");
    expect_error(128 + 41, "find while pending");
    expect_count("corrected", seen_corrected - corrected, 1);
    for (int offset = 0; offset < Period; offset++) begin
      event_cycle(offset);
      if (offset == 5) next_lane = lane_for(128 + 41);
      step();
    end
    idle(PulseWindow);
    expect_clean(128 + 41, "later find");
    expect_count("corrected", seen_corrected - corrected, 2);

    // adjacent entries met by the scrubber, the second left for the next sweep
    corrected = seen_corrected;
    upset_entry(150, bit_mask(1));
    upset_entry(151, bit_mask(2));
    park_scrubber(150);
    scrub_enable = 1'b1;
    idle(8);
    expect_clean(150, "scrub find");
    expect_error(151, "scrub find while pending");
    idle(LutDepth + 8);
    scrub_enable = 1'b0;
    idle(PulseWindow);
    expect_clean(151, "next sweep");
    expect_count("corrected", seen_corrected - corrected, 2);
  endtask

  // a flush among finds, a pending write-back, an APB write and scrub reads
  task automatic test_flush_mix();
    for (int k = 0; k < 2; k++) begin
      int corrected = seen_corrected;
      int found = seen_uncorrectable;
      int drops = table_drops_checked;
      scrub_enable = 1'b1;
      for (int offset = 0; offset < Period; offset++) begin
        event_cycle(offset);
        if (offset == 0) begin
          upset_entry(9, bit_mask(33 + k));
          upset_entry(128 + 9, bit_mask(20) | bit_mask(21 + k));
        end
        if (offset == 10) agent.post(1'b1, 128 + 100, random_entry());
        if (offset == 15) next_lane = lane_for(3);
        if (offset == 18) next_lane = lane_for(k == 0 ? 128 + 9 : 9);
        if (offset == 19) next_lane = lane_for(k == 0 ? 9 : 128 + 9);
        if (offset == 20) begin
          next_lane  = lane_for(4);
          next_flush = 1'b1;
        end
        if (offset == 22) next_lane = lane_for(5);
        step();
      end
      scrub_enable = 1'b0;
      wait_for_agent();
      idle(PulseWindow);
      expect_clean(9, "flush");
      expect_count("corrected", seen_corrected - corrected, 1);
      expect_count("uncorrectable", seen_uncorrectable - found, 1);
      expect_count("table drop", table_drops_checked - drops, 0);
      write_entry(128 + 9, agent.golden[128+9]);
    end
  endtask

  // reset while a write-back is pending and in the middle of a sweep
  task automatic test_reset_pending();
    int corrected = seen_corrected;
    longint enabled;
    park_scrubber(100);
    for (int offset = 0; offset < Period; offset++) begin
      event_cycle(offset);
      if (offset == 0) upset_entry(20, bit_mask(9));
      if (offset == 10) next_lane = lane_for(20);
      next_reset = offset == 20 || offset == 21;
      if (offset > 22 && offset < StubCycles) next_lane = random_lane(15);
      step();
    end
    idle(PulseWindow);
    expect_error(20, "reset drops the write-back");
    expect_count("corrected", seen_corrected - corrected, 0);

    scrub_enable = 1'b1;
    enabled = cycle + 1;
    while (seen_sweep == 0 || last_sweep < enabled) step();
    scrub_enable = 1'b0;
    if (last_sweep < enabled + 256 || last_sweep > enabled + 256 + PulseWindow) begin
      $fatal(1, "reset: first sweep pulse %0d cycles after the scrubber started",
             last_sweep - enabled);
    end
    idle(PulseWindow);
    expect_clean(20, "scrub after reset");
    expect_count("corrected", seen_corrected - corrected, 1);
  endtask

  // Resets that fall in the cycle of an APB write or of a write-back, in the cycle before or in the
  // one after, either one time unit before the edge that ends it or at a random time.
  task automatic test_reset_edges();
    int writes = reset_writes;
    for (int round = 0; round < 96; round++) begin
      bit writeback = round % 2 == 1;
      bit locked = (round / 2) % 2 == 1;
      int shift = (round / 4) % 3 - 1;
      int fall_time = (round < 48) ? 9 : 0;
      int index = int'($urandom_range(0, LutDepth - 1));
      int length = locked ? 2 * Period : Period;
      int fire_in = -1;
      int reset_left = 0;
      bit armed = 1'b1;

      if (!locked && shift < 0) shift = 0;
      wait_for_agent();
      if (writeback && !locked) begin
        park_scrubber(index);
        upset_entry(index, bit_mask(int'($urandom_range(0, CodeWidth - 1))));
        scrub_enable = 1'b1;
      end

      for (int offset = 0; offset < length; offset++) begin
        if (locked) event_cycle(offset % Period);

        // the write of the round
        if (writeback && locked && offset == 0) begin
          upset_entry(index, bit_mask(int'($urandom_range(0, CodeWidth - 1))));
        end
        if (writeback && locked && offset == 5) next_lane = lane_for(index);
        if (!writeback && offset == (locked ? 10 : 2)) agent.post(1'b1, index, random_entry());

        // the reset, placed by the cycle in which the write is due
        if (armed && (writeback ? !agent.wants() && model.writeback_valid :
                                  agent.wants() && agent.request.write)) begin
          if (shift < 0 && locked && offset == StubCycles - 1) begin
            fire_in = 0;
            armed   = 1'b0;
          end else if (shift >= 0 && !next_slot) begin
            fire_in = shift;
            armed   = 1'b0;
          end
        end
        if (fire_in == 0) begin
          reset_left = int'($urandom_range(2, 3));
          next_reset_offset = fall_time;
        end
        if (fire_in >= 0) fire_in--;
        if (reset_left > 0) begin
          next_reset = 1'b1;
          reset_left--;
        end
        step();
      end
      if (armed) $fatal(1, "reset edges round %0d: the write never came", round);
      scrub_enable = 1'b0;
      idle(PulseWindow);
      if (has_error(model.table_code[index])) write_entry(index, agent.golden[index]);
    end
    $display("reset edges: %0d writes met by a reset", reset_writes - writes);
  endtask

  // one copy of the write-back valid bit or index upset, idle and pending
  task automatic test_copy_upsets();
    for (int copy = 0; copy < 3; copy++) begin
      int corrected = seen_corrected;
      upset_copy(0, copy, 0);
      idle(12);
      expect_count("corrected", seen_corrected - corrected, 0);

      for (int offset = 0; offset < Period; offset++) begin
        event_cycle(offset);
        if (offset == 0) upset_entry(64 + copy, bit_mask(10 + copy));
        if (offset == 5) next_lane = lane_for(64 + copy);
        if (offset == 7 + copy) upset_copy(1, copy, copy);
        if (offset == 15) upset_copy(1, copy, 7 - copy);
        if (offset == 20) upset_copy(0, (copy + 1) % 3, 0);
        if (offset == StubCycles) upset_copy(1, copy, 6);
        if (offset == StubCycles + 1) upset_copy(0, copy, 0);
        step();
      end
      idle(PulseWindow);
      expect_clean(64 + copy, "copy upsets");
      expect_count("corrected", seen_corrected - corrected, 1);
    end
  endtask

  // random traffic with upsets of entries and copies, flushes, unlocked stretches and a reset
  task automatic test_random(int periods);
    int reset_period = periods / 2;
    for (int period = 0; period < periods; period++) begin
      int flush_offset = ($urandom_range(0, 9) == 0) ? int'($urandom_range(0, Period - 1)) : -1;
      int reset_offset = (period == reset_period) ? int'($urandom_range(0, Period - 3)) : -1;
      int stub_percent = int'($urandom_range(0, 100));
      bit unlocked = $urandom_range(0, 5) == 0;
      int length = unlocked ? int'($urandom_range(1, 80)) : Period;
      if ($urandom_range(0, 7) == 0) scrub_enable = !scrub_enable;
      for (int offset = 0; offset < length; offset++) begin
        event_cycle(offset);
        if (unlocked) begin
          next_slot  = 1'b0;
          next_start = 1'b0;
        end else begin
          next_lane = random_lane(127);
          if ($urandom_range(1, 100) > stub_percent) next_lane.valid = 1'b0;
        end
        next_flush = offset == flush_offset;
        next_reset = reset_offset >= 0 && offset >= reset_offset && offset < reset_offset + 2;
        if (agent.idle() && reset_offset < 0 && $urandom_range(0, 11) == 0) begin
          random_access(127, 1'b1);
        end

        // accesses aimed at the entry of a pending write-back
        if (agent.idle() && reset_offset < 0 && model.writeback_valid && $urandom_range(
                0, 3
            ) == 0) begin
          agent.post(1'($urandom_range(0, 2) != 0), model.writeback_index, random_entry(),
                     ($urandom_range(0, 3) == 0) ? two_bit_mask() : '0);
        end
        // one upset at a time per entry, as the protection assumes
        if ($urandom_range(0, 49) == 0) begin
          int index = int'($urandom_range(0, LutDepth - 1));
          if (!has_error(model.table_code[index])) begin
            upset_entry(index, ($urandom_range(0, 9) == 0) ? two_bit_mask() : bit_mask(
                        int'($urandom_range(0, CodeWidth - 1))));
          end
        end
        if (reset_offset < 0 && $urandom_range(0, 99) == 0) begin
          upset_copy(int'($urandom_range(0, 1)), int'($urandom_range(0, 2)), int'($urandom_range(
                     0, LutIndexWidth - 1)));
        end
        step();
      end
    end
    wait_for_agent();

    // rewrite what cannot be corrected, then let the scrubber clear the rest
    for (int index = 0; index < LutDepth; index++) begin
      entry_t value;
      if (decode(model.table_code[index], value) == ReadUncorrectable) begin
        write_entry(index, agent.golden[index]);
      end
    end
    scrub_enable = 1'b1;
    idle(2 * LutDepth + 20);
    scrub_enable = 1'b0;
    idle(PulseWindow);
    for (int index = 0; index < LutDepth; index++) expect_clean(index, "random");
  endtask

  initial begin
    if (column_mismatches() != 0) $fatal(1, "EccColumn differs from the specification's columns");
    model = new();
    agent = new(model);
    cycle = 0;
    stubs_checked = 0;
    drops_checked = 0;
    table_drops_checked = 0;
    bend_tol = 0;
    scrub_enable = 1'b0;
    entry_upset_count = 0;
    copy_upset_count = 0;
    seen_corrected = 0;
    seen_uncorrectable = 0;
    seen_sweep = 0;
    last_sweep = 0;
    next_slot = 1'b0;
    next_start = 1'b0;
    next_flush = 1'b0;
    next_reset = 1'b0;
    next_reset_offset = 0;
    next_tol = -1;
    next_lane = '0;
    reset_before = 1'b0;
    fall_offset = 0;
    reset_falls = 0;
    reset_write.valid = 1'b0;
    reset_writes = 0;
    reset_writes_done = 0;
    lane = '0;
    sched_geom = '0;
    sched_geom_cfg = CfgReset;
    scrub = 1'b0;
    lut_req = '0;
    flush = 1'b0;

    rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    rst_ni <= 1'b1;
    idle(3);

    // the whole table is written while no event is open, so that every entry is known
    for (int index = 0; index < LutDepth; index++) write_entry(index, random_entry());

    test_arithmetic();
    test_access_timing();
    test_table_edges();
    test_reset();

    for (int period = 0; period < 200; period++) begin
      run_period(int'($urandom_range(0, 100)), 15);
      if (period % 50 == 25) begin
        idle(int'($urandom_range(1, 60)));
      end
      if (period % 50 == 40) begin
        for (int offset = 0; offset < Period; offset++) begin
          next_slot  = offset < StubCycles;
          next_start = offset == 0;
          next_lane  = random_lane(15);
          next_flush = offset == 20;
          step();
        end
        idle(40);
      end
    end
    wait_for_agent();

    test_lookup_bits();
    test_scrub_bits();
    test_apb_bits();
    test_double_bits();
    test_sweep();
    test_write_pending();
    test_write_in_decoder();
    test_three_way();
    test_same_entry_finds();
    test_find_while_pending();
    test_flush_mix();
    test_reset_pending();
    test_reset_edges();
    test_copy_upsets();
    test_random(300);

    wait_for_agent();
    idle(LatGeom + PulseWindow + 2);
    if (model.pulses.size() != 0) $fatal(1, "%0d pulses never seen", model.pulses.size());

    $display("%0d stubs, %0d drops, %0d table drops and %0d table accesses checked", stubs_checked,
             drops_checked, table_drops_checked, agent.acks);
    $display(
        "%0d entry upsets, %0d copy upsets, %0d corrections, %0d uncorrectable finds, %0d sweeps",
        entry_upset_count, copy_upset_count, seen_corrected, seen_uncorrectable, seen_sweep);
    $display("write-backs: %0d queued, %0d not queued, %0d cancelled by a write", model.queued,
             model.not_queued, model.cancelled);
    $display("%0d resets, %0d table writes in the cycle of the fall, %0d of them done",
             reset_falls, reset_writes, reset_writes_done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
