// a hierarchical reference into a generate block takes only constant indices in Verilator 5.052,
// so every pair, sector and link is spelt out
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
`define BHT_UPSET_ALIGN_ID { \
  `BHT_UPSET_DUT.u_ingress.u_align.event_id_q, \
  `BHT_UPSET_DUT.u_ingress.u_align.first_q \
}
`define BHT_UPSET_LOCK_HISTORY { \
  `BHT_UPSET_DUT.u_ingress.u_timer.ready_q, \
  `BHT_UPSET_DUT.u_ingress.u_timer.row_q, \
  `BHT_UPSET_DUT.u_ingress.u_timer.window_q \
}
`define BHT_UPSET_FIFO_DATA(s) {`BHT_UPSET_FIFO(s).entry_q, `BHT_UPSET_FIFO(s).head_q}
`define BHT_UPSET_COPIES { \
  `BHT_UPSET_DUT.u_ingress.u_align.enable_q, \
  `BHT_UPSET_DUT.u_schedule.slot_cfg_q, \
  `BHT_UPSET_DUT.u_schedule.slot_desc_q, \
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
  `BHT_UPSET_DUT.u_regfile.link_count_q, \
  `BHT_UPSET_DUT.u_regfile.trunc_count_q, \
  `BHT_UPSET_DUT.u_regfile.overflow_count_q, \
  `BHT_UPSET_DUT.u_regfile.bend_count_q, \
  `BHT_UPSET_DUT.u_regfile.reject_count_q, \
  `BHT_UPSET_DUT.u_regfile.owner_count_q, \
  `BHT_UPSET_DUT.u_regfile.dup_count_q, \
  `BHT_UPSET_DUT.u_regfile.event_count_q, \
  `BHT_UPSET_DUT.u_regfile.resync_count_q, \
  `BHT_UPSET_DUT.u_regfile.lock_count_q \
}

`define BHT_UPSET_FLIP(target) \
  begin \
    target = target ^ ({{($bits(target) - 1) {1'b0}}, 1'b1} << bit_index); \
  end

interface bht_upset_if (
    input logic clk
);
  import bht_pkg::*;

  typedef enum int {
    FlipTable,
    FlipState,
    FlipCopy,
    FlipChain,
    FlipHeld
  } flip_kind_e;

  // a string written through a virtual interface cannot wake a process, so groups go by number
  string group_names[$] = '{
      "",
      "rx_state",
      "rx_data",
      "align_read",
      "align_id",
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
      "counters"
  };

  function automatic int group_code(string group);
    foreach (group_names[i]) if (group_names[i] == group) return i;
    $fatal(1, "no group %s", group);
    return 0;
  endfunction

  // one flip at a time, made by the process below and not by the caller's, because Verilator
  // 5.052 rejects a write into a design flop from a task that a class calls through a virtual
  // interface
  bit flip_pending;
  flip_kind_e flip_kind;
  int flip_group;
  int flip_unit;
  int flip_copy;
  int flip_index;
  logic [CodeWidth-1:0] flip_mask;

  initial
    forever begin
      wait (flip_pending);
      case (flip_kind)
        FlipTable: apply_table(flip_unit, flip_index, flip_mask);
        FlipState: apply_state(flip_group, flip_unit, flip_index);
        FlipCopy:  apply_copy(flip_group, flip_unit, flip_copy, flip_index);
        FlipChain: apply_chain(flip_unit, flip_index);
        default:   apply_held(flip_unit, flip_index);
      endcase
      flip_pending = 1'b0;
    end

  task automatic post(flip_kind_e kind, string group, int unit, int copy, int index,
                      logic [CodeWidth-1:0] mask = '0);
    wait (!flip_pending);
    flip_kind = kind;
    flip_group = group_code(group);
    flip_unit = unit;
    flip_copy = copy;
    flip_index = index;
    flip_mask = mask;
    flip_pending = 1'b1;
    wait (!flip_pending);
  endtask

  // geometry table words, {check bits, entry}
  task automatic table_flip(int pair, int index, logic [CodeWidth-1:0] mask);
    if (index < 0 || index >= 256) $fatal(1, "table_flip: no entry %0d", index);
    if (pair < 0 || pair >= NumPairs) $fatal(1, "table_flip: no pair %0d", pair);
    post(FlipTable, "", pair, 0, index, mask);
  endtask

  task automatic apply_table(int pair, int index, logic [CodeWidth-1:0] mask);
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
  endtask

  task automatic table_peek(int pair, int index, output logic [CodeWidth-1:0] word);
    if (index < 0 || index >= 256) $fatal(1, "table_peek: no entry %0d", index);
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
  endtask

  // unprotected state, unit is the link or sector and bit_index counts over the whole group
  function automatic int state_units(string group);
    case (group)
      "rx_state", "rx_data": return NumLinks;
      "fifo_data", "bins", "stub_store", "sector_lists", "sector_control": return NumSectors;
      default: return 1;
    endcase
  endfunction

  function automatic int state_width(string group);
    case (group)
      "rx_state": return $bits(`BHT_UPSET_RX_STATE(0));
      "rx_data": return $bits(`BHT_UPSET_RX_DATA(0));
      "align_read": return $bits(`BHT_UPSET_ALIGN_READ);
      "align_id": return $bits(`BHT_UPSET_ALIGN_ID);
      "status_id": return $bits(`BHT_UPSET_DUT.u_regfile.event_id_q);
      "lock_history": return $bits(`BHT_UPSET_LOCK_HISTORY);
      "fifo_data": return $bits(`BHT_UPSET_FIFO_DATA(0));
      "copies": return $bits(`BHT_UPSET_COPIES);
      "bins": return $bits(`BHT_UPSET_BINS(0));
      "stub_store": return 2 * $size(`BHT_UPSET_STORE(0, 0)) * $bits(`BHT_UPSET_STORE(0, 0) [0]);
      "sector_lists": return $bits(`BHT_UPSET_SECTOR_LISTS(0));
      "tracks": return $bits(`BHT_UPSET_TRACKS);
      "sector_control": return $bits(`BHT_UPSET_SECTOR_CONTROL(0));
      "control": return $bits(`BHT_UPSET_CONTROL);
      "counters": return $bits(`BHT_UPSET_COUNTERS);
      default: $fatal(1, "no state group %s", group);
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
      "align_read": `BHT_UPSET_FLIP(`BHT_UPSET_ALIGN_READ)
      "align_id": `BHT_UPSET_FLIP(`BHT_UPSET_ALIGN_ID)
      "status_id": `BHT_UPSET_FLIP(`BHT_UPSET_DUT.u_regfile.event_id_q)
      "lock_history": `BHT_UPSET_FLIP(`BHT_UPSET_LOCK_HISTORY)
      "copies": `BHT_UPSET_FLIP(`BHT_UPSET_COPIES)
      "tracks": `BHT_UPSET_FLIP(`BHT_UPSET_TRACKS)
      "control": `BHT_UPSET_FLIP(`BHT_UPSET_CONTROL)
      "counters": `BHT_UPSET_FLIP(`BHT_UPSET_COUNTERS)
      default: sector_flip(group, unit, bit_index);
    endcase
  endtask

  task automatic rx_state_flip(int link, int bit_index);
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
  endtask

  task automatic rx_data_flip(int link, int bit_index);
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
  endtask

  task automatic sector_flip(string group, int sector, int bit_index);
    case (group)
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
      "stub_store": stub_store_flip(sector, bit_index);
      default: $fatal(1, "no state group %s", group);
    endcase
  endtask

  // the two lanes of a stub store, entry by entry
  task automatic stub_store_flip(int sector, int bit_index);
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
  endtask

  // triple-redundant registers, unit is the pair or sector
  function automatic int group_units(string group);
    return 1;
  endfunction

  function automatic int reg_width(string group, int unit);
    $fatal(1, "no protected register group %s", group);
    return 0;
  endfunction

  task automatic reg_flip(string group, int unit, int copy, int bit_index);
    if (unit < 0 || unit >= group_units(
            group
        ) || bit_index < 0 || bit_index >= reg_width(
            group, unit
        ) || copy < 0 || copy > 2)
      $fatal(1, "reg_flip: %s has no unit %0d copy %0d bit %0d", group, unit, copy, bit_index);
    post(FlipCopy, group, unit, copy, bit_index);
  endtask

  task automatic apply_copy(string group, int unit, int copy, int bit_index);
  endtask

  function automatic int reset_stages();
    return 2;
  endfunction

  task automatic reset_flip(int chain, int stage);
    if (chain < 0 || chain > 2 || stage < 0 || stage >= reset_stages())
      $fatal(1, "reset_flip: no chain %0d stage %0d", chain, stage);
    post(FlipChain, "", chain, 0, stage);
  endtask

  task automatic apply_chain(int chain, int stage);
  endtask

  function automatic bit write_back_pending(int pair);
    return 0;
  endfunction

  function automatic bit request_held();
    return 0;
  endfunction

  task automatic write_back_data_flip(int pair, int bit_index);
    post(FlipHeld, "", pair, 0, bit_index);
  endtask

  task automatic apply_held(int pair, int bit_index);
  endtask

endinterface
