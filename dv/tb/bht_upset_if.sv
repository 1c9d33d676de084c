// a hierarchical reference into a generate block takes only constant indices in Verilator 5.052,
// so every pair, sector and link is spelt out
// the gate build defines BHT_GATE_<unit> for the unit that runs as a netlist, which has none of
// these signals in any copy, so every reference into it is left out and a flip of its state stops
`define BHT_UPSET_DUT tb_top.u_dut
`define BHT_UPSET_LUT(p) `BHT_UPSET_DUT.g_geom[p].u_geom.u_lut.g_flop.mem_q
`define BHT_UPSET_RX(l) `BHT_UPSET_DUT.u_ingress.g_rx[l].u_rx
`define BHT_UPSET_FIFO(s) `BHT_UPSET_DUT.u_distributor.g_sector[s].u_fifo
`define BHT_UPSET_ACCEPT(s) `BHT_UPSET_DUT.u_distributor.u_accept.g_sector[s]
`define BHT_UPSET_SECTOR(s) `BHT_UPSET_DUT.g_sector[s].u_sector
`define BHT_UPSET_STORE(s, n) `BHT_UPSET_SECTOR(s).u_store.g_lane[n].u_ram.g_flop.mem_q

// state without copies, one concatenation for each row of the state table
`define BHT_UPSET_RX_STATE(l) { \
  `BHT_UPSET_RX(l).wr_ptr_q, \
  `BHT_UPSET_RX(l).rd_ptr_q, \
  `BHT_UPSET_RX(l).fill_q, \
  `BHT_UPSET_RX(l).in_frame_q, \
  `BHT_UPSET_RX(l).index_q, \
  `BHT_UPSET_RX(l).header_taken_q \
}
`define BHT_UPSET_RX_DATA(l) {`BHT_UPSET_RX(l).buffer_q, `BHT_UPSET_RX(l).crc_q}
`define BHT_UPSET_ALIGN_READ { \
  `BHT_UPSET_DUT.u_ingress.u_align.active_q, \
  `BHT_UPSET_DUT.u_ingress.u_align.misaligned_q \
}
`define BHT_UPSET_LOCK_HISTORY { \
  `BHT_UPSET_DUT.u_ingress.u_timer.row_q, \
  `BHT_UPSET_DUT.u_ingress.u_timer.window_q \
}
`define BHT_UPSET_FIFO_DATA(s) {`BHT_UPSET_FIFO(s).entry_q, `BHT_UPSET_FIFO(s).head_q}
`define BHT_UPSET_COPIES { \
  `BHT_UPSET_DUT.u_ingress.u_align.enable_q, \
  `BHT_UPSET_DUT.u_schedule.slot_cfg_q, \
  `BHT_UPSET_DUT.u_schedule.slot_desc_q, \
  `BHT_UPSET_DUT.u_schedule.slot_table_error_q, \
  `BHT_UPSET_DUT.u_schedule.unit_egress_table_error_q, \
  `BHT_UPSET_DUT.u_schedule.unit_cfg_q, \
  `BHT_UPSET_DUT.u_schedule.unit_assoc_desc_q, \
  `BHT_UPSET_DUT.u_schedule.unit_egress_desc_q \
}
`define BHT_UPSET_BINS(s) { \
  `BHT_UPSET_SECTOR(s).u_accumulator.mask_plane_q, \
  `BHT_UPSET_SECTOR(s).u_accumulator.count_plane_q \
}
`define BHT_UPSET_SECTOR_LISTS(s) { \
  `BHT_UPSET_SECTOR(s).u_peak_finder.list_valid_q, \
  `BHT_UPSET_SECTOR(s).u_peak_finder.list_q, \
  `BHT_UPSET_SECTOR(s).u_associator.cand_buf_q, \
  `BHT_UPSET_SECTOR(s).u_associator.flags_buf_q, \
  `BHT_UPSET_SECTOR(s).u_associator.stub_valid_q, \
  `BHT_UPSET_SECTOR(s).u_associator.stub_residual_q, \
  `BHT_UPSET_SECTOR(s).u_associator.stub_z_q, \
  `BHT_UPSET_SECTOR(s).u_associator.stub_id_q \
}
`define BHT_UPSET_TRACKS { \
  `BHT_UPSET_DUT.u_merger.u_intake.buffer_body_q, \
  `BHT_UPSET_DUT.u_merger.u_intake.buffer_valid_q, \
  `BHT_UPSET_DUT.u_merger.u_intake.buffer_owner_drop_q, \
  `BHT_UPSET_DUT.u_merger.u_intake.buffer_dup_drop_q, \
  `BHT_UPSET_DUT.u_egress.crc_q \
}
`define BHT_UPSET_SECTOR_CONTROL(s) { \
  `BHT_UPSET_ACCEPT(s).accepted_q, \
  `BHT_UPSET_ACCEPT(s).trunc_flag_q, \
  `BHT_UPSET_SECTOR(s).u_accumulator.scan_row_q, \
  `BHT_UPSET_SECTOR(s).u_associator.u_read_seq.step_q, \
  `BHT_UPSET_SECTOR(s).u_associator.u_read_seq.parity_q, \
  `BHT_UPSET_SECTOR(s).u_associator.k_field_q, \
  `BHT_UPSET_SECTOR(s).u_associator.link_good_q \
}
`define BHT_UPSET_CONTROL { \
  `BHT_UPSET_DUT.u_distributor.u_intake.u_intake_seq.step_q, \
  `BHT_UPSET_DUT.u_distributor.u_intake.u_intake_seq.parity_q, \
  `BHT_UPSET_DUT.u_distributor.u_pop.u_window_seq.step_q, \
  `BHT_UPSET_DUT.u_distributor.u_pop.u_window_seq.parity_q, \
  `BHT_UPSET_DUT.u_merger.u_intake.u_intake_seq.step_q, \
  `BHT_UPSET_DUT.u_merger.u_intake.u_intake_seq.parity_q, \
  `BHT_UPSET_DUT.u_merger.u_rank.u_rank_seq.step_q, \
  `BHT_UPSET_DUT.u_merger.u_rank.u_rank_seq.parity_q, \
  `BHT_UPSET_DUT.u_egress.step_q, \
  `BHT_UPSET_DUT.u_egress.parity_q \
}
`define BHT_UPSET_COUNTERS { \
  `BHT_UPSET_DUT.u_regfile.u_counters.link_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.trunc_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.overflow_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.bend_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.reject_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.owner_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.dup_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.event_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.resync_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.lock_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.correction_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.uncorrectable_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.table_drop_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.sweep_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.upset_count_q, \
  `BHT_UPSET_DUT.u_regfile.u_counters.table_error_q \
}

`define BHT_UPSET_REGFILE `BHT_UPSET_DUT.u_regfile
`define BHT_UPSET_GEOM(p) `BHT_UPSET_DUT.g_geom[p].u_geom
`define BHT_UPSET_TIMER `BHT_UPSET_DUT.u_ingress.u_timer
`define BHT_UPSET_ALIGN `BHT_UPSET_DUT.u_ingress.u_align
`define BHT_UPSET_SCHEDULE `BHT_UPSET_DUT.u_schedule
`define BHT_UPSET_CHAIN(c) `BHT_UPSET_DUT.u_reset_sync.g_chain[c]

`define BHT_UPSET_COPY(wrapper) \
  case (copy) \
    0: wrapper.copy0_q[bit_index] ^= 1'b1; \
    1: wrapper.copy1_q[bit_index] ^= 1'b1; \
    2: wrapper.copy2_q[bit_index] ^= 1'b1; \
    default: begin \
      wrapper.copy0_q[bit_index] ^= 1'b1; \
      wrapper.copy1_q[bit_index] ^= 1'b1; \
      wrapper.copy2_q[bit_index] ^= 1'b1; \
    end \
  endcase
`define BHT_UPSET_VOTE(wrapper, i) \
  (wrapper.copy0_q[i] & wrapper.copy1_q[i] | wrapper.copy1_q[i] & wrapper.copy2_q[i] | \
   wrapper.copy0_q[i] & wrapper.copy2_q[i])

`define BHT_UPSET_FLIP(target) \
  begin \
    target = target ^ ({{($bits(target) - 1) {1'b0}}, 1'b1} << bit_index); \
  end

// a flop in front of a table macro, whose edge check is told of the upset
`define BHT_UPSET_FRONT_FLIP(p, field) \
  begin \
    `BHT_UPSET_GEOM(p).u_lut.u_chk.upset_time = $realtime; \
    `BHT_UPSET_FLIP(`BHT_UPSET_GEOM(p).field) \
  end

interface bht_upset_if (
    input logic clk
);
  import bht_pkg::*;

  typedef enum logic [1:0] {
    FlipTable,
    FlipState,
    FlipCopy,
    FlipChain
  } flip_kind_e;

  string group_names[$] = '{
      "",
      "rx_state",
      "rx_data",
      "align_read",
      "status_id",
      "lock_history",
      "fifo_data",
      "copies",
      "bins",
      "stub_store",
      "sector_lists",
      "tracks",
      "sector_control",
      "control",
      "counters",
      "request_code",
      "write_back_code",
      "scrub_pointer",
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

  function automatic int group_code(string group);
    foreach (group_names[i]) if (group_names[i] == group) return i;
    $fatal(1, "no group %s", group);
    return 0;
  endfunction

  // what a virtual interface writes must be packed, so a request is one vector and the group goes
  // by number
  typedef struct packed {
    flip_kind_e kind;
    logic [7:0] group;
    logic [7:0] unit;
    logic [1:0] copy;
    logic [31:0] index;
    logic [CodeWidth-1:0] mask;
  } flip_t;

  localparam int MaxFlips = 8;

  flip_t [MaxFlips-1:0] flip_slots;
  int flips_waiting;
  int flips_posted;
  int flips_made;

  // Flips are made two time units after a rising edge, so each lands in the cycle that the next
  // edge ends, away from every edge and from the testbench's own steps. They are made by a
  // process without delays, woken by a strobe that a process with a delay toggles: Verilator
  // evaluates again, after every delay that ends, the logic that reads what a process with
  // delays writes, which for the flopped state of the design is nearly all of it. Verilator
  // 5.052 also rejects a write into a design flop from a task that a class calls through a
  // virtual interface, and a flip made in the time step of an edge can miss the logic that
  // compares the copies.
  logic flip_strobe = 1'b0;

  initial
    forever begin
      @(posedge clk);
      #2 flip_strobe = !flip_strobe;
    end

  always @(flip_strobe) begin
    for (int n = 0; n < flips_waiting; n++) begin
      flip_t item;
      item = flip_slots[n];
      case (item.kind)
        FlipTable: apply_table(int'(item.unit), int'(item.index), item.mask);
        FlipState: apply_state(group_names[item.group], int'(item.unit), int'(item.index));
        FlipCopy:
        apply_copy(group_names[item.group], int'(item.unit), int'(item.copy), int'(item.index));
        default: apply_chain(int'(item.unit), int'(item.index));
      endcase
    end
    flips_made += flips_waiting;
    flips_waiting = 0;
  end

  // returns once the flip is made, in the cycle after the one in which it was asked for
  task automatic post(flip_kind_e kind, string group, int unit, int copy, int index,
                      logic [CodeWidth-1:0] mask = '0);
    int ticket;
    if (flips_waiting == MaxFlips) $fatal(1, "more than %0d flips in one cycle", MaxFlips);
    flip_slots[flips_waiting] = '{kind, 8'(group_code(group)), 8'(unit), 2'(copy), index, mask};
    flips_waiting++;
    flips_posted++;
    ticket = flips_posted;
    wait (flips_made >= ticket);
  endtask

  // geometry table words, {check bits, entry}
  task automatic table_flip(int pair, int index, logic [CodeWidth-1:0] mask);
    if (index < 0 || index >= 256) $fatal(1, "table_flip: no entry %0d", index);
    if (pair < 0 || pair >= NumPairs) $fatal(1, "table_flip: no pair %0d", pair);
    post(FlipTable, "", pair, 0, index, mask);
  endtask

  task automatic apply_table(int pair, int index, logic [CodeWidth-1:0] mask);
`ifndef BHT_GATE_bht_geom
    case (pair)
      0: `BHT_UPSET_LUT(0) [index] ^= mask;
      1: `BHT_UPSET_LUT(1) [index] ^= mask;
      2: `BHT_UPSET_LUT(2) [index] ^= mask;
      3: `BHT_UPSET_LUT(3) [index] ^= mask;
      4: `BHT_UPSET_LUT(4) [index] ^= mask;
      5: `BHT_UPSET_LUT(5) [index] ^= mask;
      6: `BHT_UPSET_LUT(6) [index] ^= mask;
      7: `BHT_UPSET_LUT(7) [index] ^= mask;
      8: `BHT_UPSET_LUT(8) [index] ^= mask;
      default: $fatal(1, "table_flip: no pair %0d", pair);
    endcase
`else
    $fatal(1, "table_flip: bht_geom runs in gates");
`endif
  endtask

  task automatic table_peek(int pair, int index, output logic [CodeWidth-1:0] word);
    if (index < 0 || index >= 256) $fatal(1, "table_peek: no entry %0d", index);
`ifndef BHT_GATE_bht_geom
    case (pair)
      0: word = `BHT_UPSET_LUT(0) [index];
      1: word = `BHT_UPSET_LUT(1) [index];
      2: word = `BHT_UPSET_LUT(2) [index];
      3: word = `BHT_UPSET_LUT(3) [index];
      4: word = `BHT_UPSET_LUT(4) [index];
      5: word = `BHT_UPSET_LUT(5) [index];
      6: word = `BHT_UPSET_LUT(6) [index];
      7: word = `BHT_UPSET_LUT(7) [index];
      8: word = `BHT_UPSET_LUT(8) [index];
      default: $fatal(1, "table_peek: no pair %0d", pair);
    endcase
`else
    $fatal(1, "table_peek: bht_geom runs in gates");
`endif
  endtask

  // unprotected state, unit is the link or sector and bit_index counts over the whole group
  function automatic int state_units(string group);
    case (group)
      "rx_state", "rx_data": return NumLinks;
      "fifo_data", "bins", "stub_store", "sector_lists", "sector_control": return NumSectors;
      "write_back_code", "scrub_pointer": return NumPairs;
      default: return 1;
    endcase
  endfunction

  function automatic int state_width(string group);
    case (group)
`ifndef BHT_GATE_bht_ingress
      "rx_state": return $bits(`BHT_UPSET_RX_STATE(0));
      "rx_data": return $bits(`BHT_UPSET_RX_DATA(0));
      "align_read": return $bits(`BHT_UPSET_ALIGN_READ);
      "lock_history": return $bits(`BHT_UPSET_LOCK_HISTORY);
`endif
`ifndef BHT_GATE_bht_distributor
      "fifo_data": return $bits(`BHT_UPSET_FIFO_DATA(0));
`endif
`ifndef BHT_GATE_bht_ingress
`ifndef BHT_GATE_bht_schedule
      "copies": return $bits(`BHT_UPSET_COPIES);
`endif
`endif
`ifndef BHT_GATE_bht_sector
      "bins": return $bits(`BHT_UPSET_BINS(0));
      "stub_store": return 2 * $size(`BHT_UPSET_STORE(0, 0)) * $bits(`BHT_UPSET_STORE(0, 0) [0]);
      "sector_lists": return $bits(`BHT_UPSET_SECTOR_LISTS(0));
`endif
`ifndef BHT_GATE_bht_merger
`ifndef BHT_GATE_bht_egress
      "tracks": return $bits(`BHT_UPSET_TRACKS);
`endif
`endif
`ifndef BHT_GATE_bht_distributor
`ifndef BHT_GATE_bht_sector
      "sector_control": return $bits(`BHT_UPSET_SECTOR_CONTROL(0));
`endif
`endif
`ifndef BHT_GATE_bht_distributor
`ifndef BHT_GATE_bht_merger
`ifndef BHT_GATE_bht_egress
      "control": return $bits(`BHT_UPSET_CONTROL);
`endif
`endif
`endif
`ifndef BHT_GATE_bht_regfile
      "status_id": return $bits(`BHT_UPSET_DUT.u_regfile.event_id_q);
      "counters": return $bits(`BHT_UPSET_COUNTERS);
      "request_code": return $bits(`BHT_UPSET_REGFILE.wcode_q);
`endif
`ifndef BHT_GATE_bht_geom
      "write_back_code": return $bits(`BHT_UPSET_GEOM(0).writeback_code_q);
      "scrub_pointer": return $bits(`BHT_UPSET_GEOM(0).scrub_pointer_q);
`endif
      default: $fatal(1, "no state group %s in this build", group);
    endcase
    return 0;
  endfunction

  task automatic state_flip(string group, int unit, int bit_index);
    if (unit < 0 || unit >= state_units(group) || bit_index < 0 || bit_index >= state_width(group))
      $fatal(1, "state_flip: %s has no unit %0d bit %0d", group, unit, bit_index);
    post(FlipState, group, unit, 0, bit_index);
  endtask

  task automatic apply_state(string group, int unit, int bit_index);
    case (group)
      "rx_state": rx_state_flip(unit, bit_index);
      "rx_data": rx_data_flip(unit, bit_index);
`ifndef BHT_GATE_bht_ingress
      "align_read": `BHT_UPSET_FLIP(`BHT_UPSET_ALIGN_READ)
      "lock_history": `BHT_UPSET_FLIP(`BHT_UPSET_LOCK_HISTORY)
`endif
`ifndef BHT_GATE_bht_ingress
`ifndef BHT_GATE_bht_schedule
      "copies": `BHT_UPSET_FLIP(`BHT_UPSET_COPIES)
`endif
`endif
`ifndef BHT_GATE_bht_merger
`ifndef BHT_GATE_bht_egress
      "tracks": `BHT_UPSET_FLIP(`BHT_UPSET_TRACKS)
`endif
`endif
`ifndef BHT_GATE_bht_distributor
`ifndef BHT_GATE_bht_merger
`ifndef BHT_GATE_bht_egress
      "control": `BHT_UPSET_FLIP(`BHT_UPSET_CONTROL)
`endif
`endif
`endif
`ifndef BHT_GATE_bht_regfile
      "status_id": `BHT_UPSET_FLIP(`BHT_UPSET_DUT.u_regfile.event_id_q)
      "counters": `BHT_UPSET_FLIP(`BHT_UPSET_COUNTERS)
      "request_code": begin
        front_upset_all();
        `BHT_UPSET_FLIP(`BHT_UPSET_REGFILE.wcode_q)
      end
`endif
      "write_back_code": write_back_code_flip(unit, bit_index);
      "scrub_pointer": scrub_pointer_flip(unit, bit_index);
      default: sector_flip(group, unit, bit_index);
    endcase
  endtask

  // the held request's code word reaches the table macro of every pair
  task automatic front_upset_all();
`ifndef BHT_GATE_bht_geom
    `BHT_UPSET_GEOM(0).u_lut.u_chk.upset_time = $realtime;
    `BHT_UPSET_GEOM(1).u_lut.u_chk.upset_time = $realtime;
    `BHT_UPSET_GEOM(2).u_lut.u_chk.upset_time = $realtime;
    `BHT_UPSET_GEOM(3).u_lut.u_chk.upset_time = $realtime;
    `BHT_UPSET_GEOM(4).u_lut.u_chk.upset_time = $realtime;
    `BHT_UPSET_GEOM(5).u_lut.u_chk.upset_time = $realtime;
    `BHT_UPSET_GEOM(6).u_lut.u_chk.upset_time = $realtime;
    `BHT_UPSET_GEOM(7).u_lut.u_chk.upset_time = $realtime;
    `BHT_UPSET_GEOM(8).u_lut.u_chk.upset_time = $realtime;
`endif
  endtask

  task automatic write_back_code_flip(int pair, int bit_index);
`ifndef BHT_GATE_bht_geom
    case (pair)
      0: `BHT_UPSET_FRONT_FLIP(0, writeback_code_q)
      1: `BHT_UPSET_FRONT_FLIP(1, writeback_code_q)
      2: `BHT_UPSET_FRONT_FLIP(2, writeback_code_q)
      3: `BHT_UPSET_FRONT_FLIP(3, writeback_code_q)
      4: `BHT_UPSET_FRONT_FLIP(4, writeback_code_q)
      5: `BHT_UPSET_FRONT_FLIP(5, writeback_code_q)
      6: `BHT_UPSET_FRONT_FLIP(6, writeback_code_q)
      7: `BHT_UPSET_FRONT_FLIP(7, writeback_code_q)
      8: `BHT_UPSET_FRONT_FLIP(8, writeback_code_q)
      default: ;
    endcase
`endif
  endtask

  task automatic scrub_pointer_flip(int pair, int bit_index);
`ifndef BHT_GATE_bht_geom
    case (pair)
      0: `BHT_UPSET_FRONT_FLIP(0, scrub_pointer_q)
      1: `BHT_UPSET_FRONT_FLIP(1, scrub_pointer_q)
      2: `BHT_UPSET_FRONT_FLIP(2, scrub_pointer_q)
      3: `BHT_UPSET_FRONT_FLIP(3, scrub_pointer_q)
      4: `BHT_UPSET_FRONT_FLIP(4, scrub_pointer_q)
      5: `BHT_UPSET_FRONT_FLIP(5, scrub_pointer_q)
      6: `BHT_UPSET_FRONT_FLIP(6, scrub_pointer_q)
      7: `BHT_UPSET_FRONT_FLIP(7, scrub_pointer_q)
      8: `BHT_UPSET_FRONT_FLIP(8, scrub_pointer_q)
      default: ;
    endcase
`endif
  endtask

  task automatic rx_state_flip(int link, int bit_index);
`ifndef BHT_GATE_bht_ingress
    case (link)
      0: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(0))
      1: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(1))
      2: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(2))
      3: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(3))
      4: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(4))
      5: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(5))
      6: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(6))
      7: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(7))
      8: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(8))
      9: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(9))
      10: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(10))
      11: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(11))
      12: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(12))
      13: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(13))
      14: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(14))
      15: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(15))
      16: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(16))
      17: `BHT_UPSET_FLIP(`BHT_UPSET_RX_STATE(17))
      default: ;
    endcase
`endif
  endtask

  task automatic rx_data_flip(int link, int bit_index);
`ifndef BHT_GATE_bht_ingress
    case (link)
      0: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(0))
      1: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(1))
      2: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(2))
      3: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(3))
      4: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(4))
      5: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(5))
      6: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(6))
      7: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(7))
      8: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(8))
      9: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(9))
      10: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(10))
      11: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(11))
      12: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(12))
      13: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(13))
      14: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(14))
      15: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(15))
      16: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(16))
      17: `BHT_UPSET_FLIP(`BHT_UPSET_RX_DATA(17))
      default: ;
    endcase
`endif
  endtask

  task automatic sector_flip(string group, int sector, int bit_index);
    case (group)
`ifndef BHT_GATE_bht_distributor
      "fifo_data":
      case (sector)
        0: `BHT_UPSET_FLIP(`BHT_UPSET_FIFO_DATA(0))
        1: `BHT_UPSET_FLIP(`BHT_UPSET_FIFO_DATA(1))
        2: `BHT_UPSET_FLIP(`BHT_UPSET_FIFO_DATA(2))
        3: `BHT_UPSET_FLIP(`BHT_UPSET_FIFO_DATA(3))
        4: `BHT_UPSET_FLIP(`BHT_UPSET_FIFO_DATA(4))
        5: `BHT_UPSET_FLIP(`BHT_UPSET_FIFO_DATA(5))
        6: `BHT_UPSET_FLIP(`BHT_UPSET_FIFO_DATA(6))
        7: `BHT_UPSET_FLIP(`BHT_UPSET_FIFO_DATA(7))
        default: ;
      endcase
`endif
`ifndef BHT_GATE_bht_sector
      "bins":
      case (sector)
        0: `BHT_UPSET_FLIP(`BHT_UPSET_BINS(0))
        1: `BHT_UPSET_FLIP(`BHT_UPSET_BINS(1))
        2: `BHT_UPSET_FLIP(`BHT_UPSET_BINS(2))
        3: `BHT_UPSET_FLIP(`BHT_UPSET_BINS(3))
        4: `BHT_UPSET_FLIP(`BHT_UPSET_BINS(4))
        5: `BHT_UPSET_FLIP(`BHT_UPSET_BINS(5))
        6: `BHT_UPSET_FLIP(`BHT_UPSET_BINS(6))
        7: `BHT_UPSET_FLIP(`BHT_UPSET_BINS(7))
        default: ;
      endcase
`endif
`ifndef BHT_GATE_bht_sector
      "sector_lists":
      case (sector)
        0: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_LISTS(0))
        1: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_LISTS(1))
        2: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_LISTS(2))
        3: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_LISTS(3))
        4: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_LISTS(4))
        5: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_LISTS(5))
        6: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_LISTS(6))
        7: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_LISTS(7))
        default: ;
      endcase
`endif
`ifndef BHT_GATE_bht_distributor
`ifndef BHT_GATE_bht_sector
      "sector_control":
      case (sector)
        0: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_CONTROL(0))
        1: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_CONTROL(1))
        2: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_CONTROL(2))
        3: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_CONTROL(3))
        4: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_CONTROL(4))
        5: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_CONTROL(5))
        6: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_CONTROL(6))
        7: `BHT_UPSET_FLIP(`BHT_UPSET_SECTOR_CONTROL(7))
        default: ;
      endcase
`endif
`endif
      "stub_store": stub_store_flip(sector, bit_index);
      default: $fatal(1, "no state group %s", group);
    endcase
  endtask

  // the two lanes of a stub store, entry by entry
  task automatic stub_store_flip(int sector, int bit_index);
`ifndef BHT_GATE_bht_sector
    int width = $bits(`BHT_UPSET_STORE(0, 0) [0]);
    int depth = $size(`BHT_UPSET_STORE(0, 0));
    int lane = bit_index / (width * depth);
    int index = bit_index / width % depth;
    logic [$bits(`BHT_UPSET_STORE(0, 0) [0])-1:0] mask = 1 << (bit_index % width);
    case (2 * sector + lane)
      0: `BHT_UPSET_STORE(0, 0) [index] ^= mask;
      1: `BHT_UPSET_STORE(0, 1) [index] ^= mask;
      2: `BHT_UPSET_STORE(1, 0) [index] ^= mask;
      3: `BHT_UPSET_STORE(1, 1) [index] ^= mask;
      4: `BHT_UPSET_STORE(2, 0) [index] ^= mask;
      5: `BHT_UPSET_STORE(2, 1) [index] ^= mask;
      6: `BHT_UPSET_STORE(3, 0) [index] ^= mask;
      7: `BHT_UPSET_STORE(3, 1) [index] ^= mask;
      8: `BHT_UPSET_STORE(4, 0) [index] ^= mask;
      9: `BHT_UPSET_STORE(4, 1) [index] ^= mask;
      10: `BHT_UPSET_STORE(5, 0) [index] ^= mask;
      11: `BHT_UPSET_STORE(5, 1) [index] ^= mask;
      12: `BHT_UPSET_STORE(6, 0) [index] ^= mask;
      13: `BHT_UPSET_STORE(6, 1) [index] ^= mask;
      14: `BHT_UPSET_STORE(7, 0) [index] ^= mask;
      15: `BHT_UPSET_STORE(7, 1) [index] ^= mask;
      default: ;
    endcase
`endif
  endtask

  // triple-redundant registers, unit is the pair or sector
  function automatic int group_units(string group);
    case (group)
      "write_back_valid", "write_back_index": return NumPairs;
      "fifo_read", "fifo_tail", "fifo_fill", "fifo_stored", "fifo_head_valid": return NumSectors;
      default: return 1;
    endcase
  endfunction

  function automatic int reg_width(string group, int unit);
    case (group)
`ifndef BHT_GATE_bht_regfile
      "staging": return $bits(`BHT_UPSET_REGFILE.u_tmr_staging.copy0_q);
      "active": return $bits(`BHT_UPSET_REGFILE.u_tmr_active.copy0_q);
      "commit_pending": return $bits(`BHT_UPSET_REGFILE.u_tmr_pending.copy0_q);
      "scrub_enable": return $bits(`BHT_UPSET_REGFILE.u_tmr_scrub.copy0_q);
      "low_word": return $bits(`BHT_UPSET_REGFILE.u_tmr_hold.copy0_q);
      "request": return $bits(`BHT_UPSET_REGFILE.u_tmr_request_fields.copy0_q) + 1;
`endif
`ifndef BHT_GATE_bht_geom
      "write_back_valid": return $bits(`BHT_UPSET_GEOM(0).u_tmr_writeback_valid.copy0_q);
      "write_back_index": return $bits(`BHT_UPSET_GEOM(0).u_tmr_writeback_index.copy0_q);
`endif
`ifndef BHT_GATE_bht_ingress
      "timer_flush": return $bits(`BHT_UPSET_TIMER.u_tmr_flush.copy0_q);
      "timer_ready": return $bits(`BHT_UPSET_TIMER.u_tmr_ready.copy0_q);
      "timer_locked": return $bits(`BHT_UPSET_TIMER.u_tmr_locked.copy0_q);
      "timer_lock": return $bits(`BHT_UPSET_TIMER.u_tmr_lock.copy0_q);
      "timer_phase": return $bits(`BHT_UPSET_TIMER.u_tmr_phase.copy0_q);
      "timer_read_live": return $bits(`BHT_UPSET_TIMER.u_tmr_read_live.copy0_q);
      "timer_period_start": return $bits(`BHT_UPSET_TIMER.u_tmr_period_start.copy0_q);
      "align_event_id": return $bits(`BHT_UPSET_ALIGN.u_tmr_event_id.copy0_q);
      "align_first": return $bits(`BHT_UPSET_ALIGN.u_tmr_first.copy0_q);
`endif
`ifndef BHT_GATE_bht_schedule
      "schedule_event_count": return $bits(`BHT_UPSET_SCHEDULE.u_tmr_event_count.copy0_q);
      "schedule_phase": return $bits(`BHT_UPSET_SCHEDULE.u_tmr_phase.copy0_q);
      "schedule_live": return $bits(`BHT_UPSET_SCHEDULE.u_tmr_live.copy0_q);
`endif
`ifndef BHT_GATE_bht_distributor
      "fifo_read": return $bits(`BHT_UPSET_FIFO(0).u_tmr_read.copy0_q);
      "fifo_tail": return $bits(`BHT_UPSET_FIFO(0).u_tmr_tail.copy0_q);
      "fifo_fill": return $bits(`BHT_UPSET_FIFO(0).u_tmr_fill.copy0_q);
      "fifo_stored": return $bits(`BHT_UPSET_FIFO(0).u_tmr_stored.copy0_q);
      "fifo_head_valid": return $bits(`BHT_UPSET_FIFO(0).u_tmr_head_valid.copy0_q);
`endif
      default: $fatal(1, "no protected register group %s in this build", group);
    endcase
    return 0;
  endfunction

  // copy 3 flips the bit in all three copies, an upset of the value as if it had no copies
  task automatic reg_flip(string group, int unit, int copy, int bit_index);
    int width = reg_width(group, unit);
    if (unit < 0 || unit >= group_units(group) || bit_index < 0 || bit_index >= width)
      $fatal(1, "reg_flip: %s has no unit %0d bit %0d", group, unit, bit_index);
    if (copy < 0 || copy > 3) $fatal(1, "reg_flip: no copy %0d", copy);
    post(FlipCopy, group, unit, copy, bit_index);
  endtask

  task automatic apply_copy(string group, int unit, int copy, int bit_index);
    case (group)
`ifndef BHT_GATE_bht_regfile
      "staging": `BHT_UPSET_COPY(`BHT_UPSET_REGFILE.u_tmr_staging)
      "active": `BHT_UPSET_COPY(`BHT_UPSET_REGFILE.u_tmr_active)
      "commit_pending": `BHT_UPSET_COPY(`BHT_UPSET_REGFILE.u_tmr_pending)
      "scrub_enable": `BHT_UPSET_COPY(`BHT_UPSET_REGFILE.u_tmr_scrub)
      "low_word": `BHT_UPSET_COPY(`BHT_UPSET_REGFILE.u_tmr_hold)
      // the valid bit is on top of the fields
      "request":
      if (bit_index < $bits(`BHT_UPSET_REGFILE.u_tmr_request_fields.copy0_q)) begin
        `BHT_UPSET_COPY(`BHT_UPSET_REGFILE.u_tmr_request_fields)
      end else begin
        bit_index = 0;
        `BHT_UPSET_COPY(`BHT_UPSET_REGFILE.u_tmr_request_valid)
      end
`endif
`ifndef BHT_GATE_bht_geom
      "write_back_valid":
      case (unit)
        0: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(0).u_tmr_writeback_valid)
        1: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(1).u_tmr_writeback_valid)
        2: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(2).u_tmr_writeback_valid)
        3: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(3).u_tmr_writeback_valid)
        4: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(4).u_tmr_writeback_valid)
        5: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(5).u_tmr_writeback_valid)
        6: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(6).u_tmr_writeback_valid)
        7: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(7).u_tmr_writeback_valid)
        8: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(8).u_tmr_writeback_valid)
        default: ;
      endcase
      "write_back_index":
      case (unit)
        0: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(0).u_tmr_writeback_index)
        1: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(1).u_tmr_writeback_index)
        2: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(2).u_tmr_writeback_index)
        3: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(3).u_tmr_writeback_index)
        4: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(4).u_tmr_writeback_index)
        5: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(5).u_tmr_writeback_index)
        6: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(6).u_tmr_writeback_index)
        7: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(7).u_tmr_writeback_index)
        8: `BHT_UPSET_COPY(`BHT_UPSET_GEOM(8).u_tmr_writeback_index)
        default: ;
      endcase
`endif
`ifndef BHT_GATE_bht_ingress
      "timer_flush": `BHT_UPSET_COPY(`BHT_UPSET_TIMER.u_tmr_flush)
      "timer_ready": `BHT_UPSET_COPY(`BHT_UPSET_TIMER.u_tmr_ready)
      "timer_locked": `BHT_UPSET_COPY(`BHT_UPSET_TIMER.u_tmr_locked)
      "timer_lock": `BHT_UPSET_COPY(`BHT_UPSET_TIMER.u_tmr_lock)
      "timer_phase": `BHT_UPSET_COPY(`BHT_UPSET_TIMER.u_tmr_phase)
      "timer_read_live": `BHT_UPSET_COPY(`BHT_UPSET_TIMER.u_tmr_read_live)
      "timer_period_start": `BHT_UPSET_COPY(`BHT_UPSET_TIMER.u_tmr_period_start)
      "align_event_id": `BHT_UPSET_COPY(`BHT_UPSET_ALIGN.u_tmr_event_id)
      "align_first": `BHT_UPSET_COPY(`BHT_UPSET_ALIGN.u_tmr_first)
`endif
`ifndef BHT_GATE_bht_schedule
      "schedule_event_count": `BHT_UPSET_COPY(`BHT_UPSET_SCHEDULE.u_tmr_event_count)
      "schedule_phase": `BHT_UPSET_COPY(`BHT_UPSET_SCHEDULE.u_tmr_phase)
      "schedule_live": `BHT_UPSET_COPY(`BHT_UPSET_SCHEDULE.u_tmr_live)
`endif
`ifndef BHT_GATE_bht_distributor
      "fifo_read":
      case (unit)
        0: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(0).u_tmr_read)
        1: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(1).u_tmr_read)
        2: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(2).u_tmr_read)
        3: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(3).u_tmr_read)
        4: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(4).u_tmr_read)
        5: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(5).u_tmr_read)
        6: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(6).u_tmr_read)
        7: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(7).u_tmr_read)
        default: ;
      endcase
      "fifo_tail":
      case (unit)
        0: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(0).u_tmr_tail)
        1: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(1).u_tmr_tail)
        2: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(2).u_tmr_tail)
        3: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(3).u_tmr_tail)
        4: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(4).u_tmr_tail)
        5: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(5).u_tmr_tail)
        6: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(6).u_tmr_tail)
        7: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(7).u_tmr_tail)
        default: ;
      endcase
      "fifo_fill":
      case (unit)
        0: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(0).u_tmr_fill)
        1: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(1).u_tmr_fill)
        2: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(2).u_tmr_fill)
        3: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(3).u_tmr_fill)
        4: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(4).u_tmr_fill)
        5: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(5).u_tmr_fill)
        6: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(6).u_tmr_fill)
        7: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(7).u_tmr_fill)
        default: ;
      endcase
      "fifo_stored":
      case (unit)
        0: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(0).u_tmr_stored)
        1: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(1).u_tmr_stored)
        2: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(2).u_tmr_stored)
        3: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(3).u_tmr_stored)
        4: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(4).u_tmr_stored)
        5: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(5).u_tmr_stored)
        6: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(6).u_tmr_stored)
        7: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(7).u_tmr_stored)
        default: ;
      endcase
      "fifo_head_valid":
      case (unit)
        0: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(0).u_tmr_head_valid)
        1: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(1).u_tmr_head_valid)
        2: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(2).u_tmr_head_valid)
        3: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(3).u_tmr_head_valid)
        4: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(4).u_tmr_head_valid)
        5: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(5).u_tmr_head_valid)
        6: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(6).u_tmr_head_valid)
        7: `BHT_UPSET_COPY(`BHT_UPSET_FIFO(7).u_tmr_head_valid)
        default: ;
      endcase
`endif
      default: $fatal(1, "no protected register group %s", group);
    endcase
  endtask

  // for the timing of a flip only, never for an expected value
  function automatic bit write_back_pending(int pair);
`ifndef BHT_GATE_bht_geom
    case (pair)
      0: return `BHT_UPSET_VOTE(`BHT_UPSET_GEOM(0).u_tmr_writeback_valid, 0);
      1: return `BHT_UPSET_VOTE(`BHT_UPSET_GEOM(1).u_tmr_writeback_valid, 0);
      2: return `BHT_UPSET_VOTE(`BHT_UPSET_GEOM(2).u_tmr_writeback_valid, 0);
      3: return `BHT_UPSET_VOTE(`BHT_UPSET_GEOM(3).u_tmr_writeback_valid, 0);
      4: return `BHT_UPSET_VOTE(`BHT_UPSET_GEOM(4).u_tmr_writeback_valid, 0);
      5: return `BHT_UPSET_VOTE(`BHT_UPSET_GEOM(5).u_tmr_writeback_valid, 0);
      6: return `BHT_UPSET_VOTE(`BHT_UPSET_GEOM(6).u_tmr_writeback_valid, 0);
      7: return `BHT_UPSET_VOTE(`BHT_UPSET_GEOM(7).u_tmr_writeback_valid, 0);
      8: return `BHT_UPSET_VOTE(`BHT_UPSET_GEOM(8).u_tmr_writeback_valid, 0);
      default: return 0;
    endcase
`else
    $fatal(1, "write_back_pending: bht_geom runs in gates");
    return 0;
`endif
  endfunction

  function automatic bit request_held();
`ifndef BHT_GATE_bht_regfile
    return `BHT_UPSET_VOTE(`BHT_UPSET_REGFILE.u_tmr_request_valid, 0);
`else
    $fatal(1, "request_held: bht_regfile runs in gates");
    return 0;
`endif
  endfunction

  function automatic int reset_stages();
    return 2;
  endfunction

  task automatic reset_flip(int chain, int stage);
    if (chain < 0 || chain > 2 || stage < 0 || stage >= reset_stages())
      $fatal(1, "reset_flip: no chain %0d stage %0d", chain, stage);
    post(FlipChain, "", chain, 0, stage);
  endtask

  task automatic apply_chain(int chain, int stage);
`ifndef BHT_GATE_bht_reset_sync
    case (chain)
      0:
      if (stage == 0) `BHT_UPSET_CHAIN(0).meta_q ^= 1'b1;
      else `BHT_UPSET_CHAIN(0).last_q ^= 1'b1;
      1:
      if (stage == 0) `BHT_UPSET_CHAIN(1).meta_q ^= 1'b1;
      else `BHT_UPSET_CHAIN(1).last_q ^= 1'b1;
      default:
      if (stage == 0) `BHT_UPSET_CHAIN(2).meta_q ^= 1'b1;
      else `BHT_UPSET_CHAIN(2).last_q ^= 1'b1;
    endcase
`else
    $fatal(1, "reset_flip: bht_reset_sync runs in gates");
`endif
  endtask

endinterface
