module bht_peak_finder
  import bht_pkg::*;
#(
    parameter int unsigned Cols = NumCols,
    parameter int unsigned Rows = NumRows,
    parameter int unsigned Cands = NumCands,
    parameter int unsigned WindowCycles = Period
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                            dist_peak_pop_valid_i,
    input logic                            dist_peak_pop_parity_i,
    input logic [$clog2(WindowCycles)-1:0] dist_peak_pop_addr_i,
    input logic                            dist_peak_truncated_i,

    input logic                  sched_peak_start_i,
    input logic                  sched_peak_parity_i,
    input logic [CountWidth-1:0] sched_peak_threshold_i,

    input logic                acc_peak_row_valid_i,
    input logic                acc_peak_row_parity_i,
    input logic [RowWidth-1:0] acc_peak_row_index_i,
    input bin_t [    Cols-1:0] acc_peak_row_bins_i,

    output candidate_t    [1:0][Cands-1:0] peak_assoc_list_o,
    output sector_flags_t [1:0]            peak_assoc_flags_o,
    output logic                           peak_reg_overflow_o
);

  localparam int unsigned NumParities = 2;
  localparam int unsigned ColBits = $clog2(Cols);
  localparam int unsigned RankWidth = ColBits + 1;
  localparam int unsigned SlotWidth = RankWidth + 1;
  localparam int unsigned FillWidth = $clog2(Cands + 1);
  localparam int unsigned PopAddrWidth = $clog2(WindowCycles);

  typedef logic [Cols-1:0][CountWidth-1:0] row_counts_t;

  typedef struct packed {
    logic [RowWidth-1:0]   row;
    logic [ColWidth-1:0]   col;
    logic [NumLayers-1:0]  mask;
    logic [CountWidth-1:0] count;
  } cand_data_t;

  // threshold of the event being scanned
  logic [CountWidth-1:0] threshold_q;
  logic [CountWidth-1:0] threshold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q <= CountWidth'(1);
    end else if (sched_peak_start_i) begin
      threshold_q <= sched_peak_threshold_i;
    end
  end

  assign threshold = (threshold_q == '0) ? CountWidth'(1) : threshold_q;

  // stage 1: layer counts of the incoming row
  row_counts_t counts_s1;
  bin_t [Cols-1:0] bins_s1;
  logic [RowWidth-1:0] row_s1;
  logic parity_s1;
  logic valid_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= acc_peak_row_valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_peak_row_valid_i) begin
      for (int c = 0; c < Cols; c++) begin
        counts_s1[c] <= popcount7(acc_peak_row_bins_i[c].mask);
      end
      bins_s1   <= acc_peak_row_bins_i;
      row_s1    <= acc_peak_row_index_i;
      parity_s1 <= acc_peak_row_parity_i;
    end
  end

  // stages 2 and 3: the row under test and the row above it
  row_counts_t counts_s2;
  bin_t [Cols-1:0] bins_s2;
  logic [RowWidth-1:0] row_s2;
  logic parity_s2;
  logic valid_s2;
  row_counts_t counts_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      counts_s2 <= counts_s1;
      bins_s2   <= bins_s1;
      row_s2    <= row_s1;
      parity_s2 <= parity_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      counts_s3 <= counts_s2;
    end
  end

  // local maximum, bins outside the array count zero
  row_counts_t above;
  row_counts_t below;
  logic [Cols-1:0] peak;

  assign above = (row_s2 == '0) ? '0 : counts_s3;
  assign below = (row_s2 == RowWidth'(Rows - 1)) ? '0 : counts_s1;

  // a neighbour outside the array counts zero and the threshold is at least one
  for (genvar c = 0; c < Cols; c++) begin : g_peak
    logic [CountWidth-1:0] centre;
    logic left_ok;
    logic right_ok;

    assign centre = counts_s2[c];

    if (c == 0) begin : g_left_edge
      assign left_ok = 1'b1;
    end else begin : g_left
      assign left_ok = (centre > above[c-1]) && (centre >= counts_s2[c-1])
          && (centre >= below[c-1]);
    end

    if (c == Cols - 1) begin : g_right_edge
      assign right_ok = 1'b1;
    end else begin : g_right
      assign right_ok = (centre > above[c+1]) && (centre > counts_s2[c+1])
          && (centre >= below[c+1]);
    end

    // earlier neighbours in comparator order must be strictly lower
    assign peak[c] = (centre >= threshold) && (centre > above[c]) && (centre >= below[c])
        && left_ok && right_ok;
  end

  // stage 4: peaks of one row
  logic [Cols-1:0] peak_s4;
  bin_t [Cols-1:0] bins_s4;
  logic [RowWidth-1:0] row_s4;
  logic parity_s4;
  logic valid_s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s2 && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      peak_s4   <= peak;
      bins_s4   <= bins_s2;
      row_s4    <= row_s2;
      parity_s4 <= parity_s2;
    end
  end

  // stage 5: rank of each peak within its row, counted from column Cols-1 down
  logic [ColBits:0][Cols-1:0][RankWidth-1:0] suffix;
  logic [Cols-1:0][RankWidth-1:0] rank_s5;
  logic [RankWidth-1:0] total_s5;
  logic [Cols-1:0] peak_s5;
  bin_t [Cols-1:0] bins_s5;
  logic [RowWidth-1:0] row_s5;
  logic parity_s5;
  logic valid_s5;

  for (genvar c = 0; c < Cols; c++) begin : g_suffix_init
    if (c == Cols - 1) begin : g_last
      assign suffix[0][c] = '0;
    end else begin : g_inner
      assign suffix[0][c] = RankWidth'(peak_s4[c+1]);
    end
  end

  for (genvar level = 0; level < ColBits; level++) begin : g_suffix_level
    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (c + (1 << level) < Cols) begin : g_add
        assign suffix[level+1][c] = suffix[level][c] + suffix[level][c+(1<<level)];
      end else begin : g_pass
        assign suffix[level+1][c] = suffix[level][c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4 && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s4) begin
      rank_s5   <= suffix[ColBits];
      total_s5  <= suffix[ColBits][0] + RankWidth'(peak_s4[0]);
      peak_s5   <= peak_s4;
      bins_s5   <= bins_s4;
      row_s5    <= row_s4;
      parity_s5 <= parity_s4;
    end
  end

  // stage 6: append the row's peaks to the list
  logic first_row;
  logic last_row;
  logic [FillWidth-1:0] fill_q;
  logic [FillWidth-1:0] fill_base;
  logic [SlotWidth-1:0] fill_sum;
  logic [Cols-1:0][SlotWidth-1:0] slot_of;
  logic [Cands-1:0] slot_write;
  cand_data_t [Cands-1:0] slot_data;
  logic overflow_d;

  assign first_row = row_s5 == '0;
  assign last_row  = row_s5 == RowWidth'(Rows - 1);
  assign fill_base = first_row ? '0 : fill_q;
  assign fill_sum  = SlotWidth'(fill_base) + SlotWidth'(total_s5);

  for (genvar c = 0; c < Cols; c++) begin : g_slot_of
    assign slot_of[c] = SlotWidth'(fill_base) + SlotWidth'(rank_s5[c]);
  end

  always_comb begin
    for (int slot = 0; slot < Cands; slot++) begin
      slot_write[slot] = 1'b0;
      slot_data[slot]  = '0;
      for (int c = 0; c < Cols; c++) begin
        if (peak_s5[c] && (slot_of[c] == SlotWidth'(slot))) begin
          slot_write[slot] = 1'b1;
          slot_data[slot].row = slot_data[slot].row | row_s5;
          slot_data[slot].col = slot_data[slot].col | ColWidth'(c);
          slot_data[slot].mask = slot_data[slot].mask | bins_s5[c].mask;
          slot_data[slot].count = slot_data[slot].count | bins_s5[c].count;
        end
      end
    end
  end

  logic [NumParities-1:0] overflow_q;
  logic overflow_pulse_q;

  assign overflow_d = (!first_row && overflow_q[parity_s5]) || (fill_sum > SlotWidth'(Cands));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q           <= '0;
      overflow_q       <= '0;
      overflow_pulse_q <= 1'b0;
    end else if (flush_i) begin
      fill_q           <= '0;
      overflow_q       <= '0;
      overflow_pulse_q <= 1'b0;
    end else begin
      overflow_pulse_q <= valid_s5 && last_row && overflow_d;
      if (valid_s5) begin
        fill_q <= (fill_sum > SlotWidth'(Cands)) ? FillWidth'(Cands) : FillWidth'(fill_sum);
        overflow_q[parity_s5] <= overflow_d;
      end
    end
  end

  // candidate lists by parity
  logic [NumParities-1:0][Cands-1:0] list_valid_q;
  cand_data_t [NumParities-1:0][Cands-1:0] list_q;

  for (genvar parity = 0; parity < NumParities; parity++) begin : g_list
    logic update;

    assign update = valid_s5 && (parity_s5 == parity[0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        list_valid_q[parity] <= '0;
      end else if (flush_i) begin
        list_valid_q[parity] <= '0;
      end else if (update) begin
        list_valid_q[parity] <= (first_row ? '0 : list_valid_q[parity]) | slot_write;
      end
    end

    for (genvar slot = 0; slot < Cands; slot++) begin : g_slot
      always_ff @(posedge clk_i) begin
        if (update && slot_write[slot]) begin
          list_q[parity][slot] <= slot_data[slot];
        end
      end

      assign peak_assoc_list_o[parity][slot] = '{
              valid: list_valid_q[parity][slot],
              row: list_q[parity][slot].row,
              col: list_q[parity][slot].col,
              mask: list_q[parity][slot].mask,
              count: list_q[parity][slot].count
          };
    end
  end

  // truncation flag, sampled in the last cycle of the fill window and moved next to the
  // list at the scan start, so that both flags of a parity describe the same event
  logic [NumParities-1:0] truncated_fill_q;
  logic [NumParities-1:0] truncated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      truncated_fill_q <= '0;
    end else if (flush_i) begin
      truncated_fill_q <= '0;
    end else if (dist_peak_pop_valid_i && (dist_peak_pop_addr_i == PopAddrWidth'(WindowCycles - 1))) begin
      truncated_fill_q[dist_peak_pop_parity_i] <= dist_peak_truncated_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      truncated_q <= '0;
    end else if (flush_i) begin
      truncated_q <= '0;
    end else if (sched_peak_start_i) begin
      truncated_q[sched_peak_parity_i] <= truncated_fill_q[sched_peak_parity_i];
    end
  end

  for (genvar parity = 0; parity < NumParities; parity++) begin : g_flags
    assign peak_assoc_flags_o[parity] = '{
            truncated: truncated_q[parity],
            overflow: overflow_q[parity]
        };
  end

  assign peak_reg_overflow_o = overflow_pulse_q;

endmodule
