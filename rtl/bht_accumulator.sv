module bht_accumulator
  import bht_pkg::*;
#(
    parameter int unsigned Cols  = NumCols,
    parameter int unsigned Rows  = NumRows,
    parameter int unsigned Lanes = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                      dist_acc_pop_valid_i,
    input logic                      dist_acc_pop_parity_i,
    input sector_stub_t [ Lanes-1:0] dist_acc_pop_stub_i,
    input logic         [KWidth-1:0] sched_acc_k_field_i,

    input sched_t sched_scan_i,

    output logic                acc_peak_row_valid_o,
    output logic                acc_peak_row_parity_o,
    output logic [RowWidth-1:0] acc_peak_row_index_o,
    output bin_t [    Cols-1:0] acc_peak_row_bins_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned VoteSumWidth = CountWidth + 2;
  localparam int unsigned BinRowsStages = LatBin;

  // vote control, in step with the bin function
  logic [BinRowsStages:1] vote_valid_q;
  logic [BinRowsStages:1] vote_bank_q;
  logic [BinRowsStages:1][Lanes-1:0][NumLayers-1:0] vote_layer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vote_valid_q <= '0;
    end else if (flush_i) begin
      vote_valid_q <= '0;
    end else begin
      vote_valid_q <= {vote_valid_q[BinRowsStages-1:1], dist_acc_pop_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (dist_acc_pop_valid_i) begin
      vote_bank_q[1] <= dist_acc_pop_parity_i;
      for (int lane = 0; lane < Lanes; lane++) begin
        vote_layer_q[1][lane] <= NumLayers'(1) << dist_acc_pop_stub_i[lane].layer;
      end
    end
    for (int stage = 2; stage <= BinRowsStages; stage++) begin
      if (vote_valid_q[stage-1]) begin
        vote_bank_q[stage]  <= vote_bank_q[stage-1];
        vote_layer_q[stage] <= vote_layer_q[stage-1];
      end
    end
  end

  // bin function per lane, residuals are not needed for the vote
  /* verilator lint_off UNUSEDSIGNAL */
  col_bin_t [Lanes-1:0][Cols-1:0] lane_bin;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    bht_bin_rows #(
        .Cols(Cols),
        .Rows(Rows)
    ) u_bin_rows (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .k_field_i(sched_acc_k_field_i),
        .stub_i   (dist_acc_pop_stub_i[lane]),
        .bin_o    (lane_bin[lane])
    );
  end

  // stage 5: column hits and rows
  logic [Lanes-1:0][Cols-1:0] hit_s5;
  logic [Lanes-1:0][Cols-1:0][RowBits-1:0] row_s5;
  logic [Lanes-1:0][NumLayers-1:0] layer_s5;
  logic bank_s5;
  logic valid_s5;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s5 <= 1'b0;
      hit_s5   <= '0;
    end else if (flush_i) begin
      valid_s5 <= 1'b0;
      hit_s5   <= '0;
    end else begin
      valid_s5 <= vote_valid_q[BinRowsStages];
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int c = 0; c < Cols; c++) begin
          hit_s5[lane][c] <= vote_valid_q[BinRowsStages] && lane_bin[lane][c].valid;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (vote_valid_q[BinRowsStages]) begin
      bank_s5  <= vote_bank_q[BinRowsStages];
      layer_s5 <= vote_layer_q[BinRowsStages];
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int c = 0; c < Cols; c++) begin
          row_s5[lane][c] <= lane_bin[lane][c].row[RowBits-1:0];
        end
      end
    end
  end

  // stage 6: hits split by bank, the read-modify-write stage
  logic [NumBanks-1:0][Lanes-1:0][Cols-1:0] hit_s6;
  logic [Lanes-1:0][Cols-1:0][RowBits-1:0] row_s6;
  logic [Lanes-1:0][NumLayers-1:0] layer_s6;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_s6 <= '0;
    end else if (flush_i) begin
      hit_s6 <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        hit_s6[bank] <= (bank_s5 == bank[0]) ? hit_s5 : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s5) begin
      row_s6   <= row_s5;
      layer_s6 <= layer_s5;
    end
  end

  // scan and clear, one row per cycle from the start pulse
  logic scan_active_q;
  logic [RowBits-1:0] scan_row_q;
  logic scan_bank_q;
  logic scan_read;
  logic [RowBits-1:0] scan_row;
  logic scan_bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_active_q <= 1'b0;
      scan_row_q    <= '0;
      scan_bank_q   <= 1'b0;
    end else if (flush_i) begin
      scan_active_q <= 1'b0;
      scan_row_q    <= '0;
    end else if (sched_scan_i.start) begin
      scan_active_q <= 1'b1;
      scan_row_q    <= RowBits'(1);
      scan_bank_q   <= sched_scan_i.index[0];
    end else if (scan_active_q) begin
      scan_active_q <= scan_row_q != RowBits'(Rows - 1);
      scan_row_q    <= scan_row_q + 1'b1;
    end
  end

  assign scan_read = sched_scan_i.start || scan_active_q;
  assign scan_row  = sched_scan_i.start ? '0 : scan_row_q;
  assign scan_bank = sched_scan_i.start ? sched_scan_i.index[0] : scan_bank_q;

  // banks
  bin_t [NumBanks-1:0][Rows-1:0][Cols-1:0] bank_q;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic clear;

      assign clear = flush_i || (scan_read && (scan_bank == bank[0]) && (scan_row == RowBits'(r)));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [Lanes-1:0] hit;
        logic [NumLayers-1:0] layers;
        logic [VoteSumWidth-1:0] total;
        bin_t bin_d;

        always_comb begin
          layers = '0;
          total  = VoteSumWidth'(bank_q[bank][r][c].count);
          for (int lane = 0; lane < Lanes; lane++) begin
            hit[lane] = hit_s6[bank][lane][c] && (row_s6[lane][c] == RowBits'(r));
            if (hit[lane]) begin
              layers = layers | layer_s6[lane];
              total  = total + 1'b1;
            end
          end
          bin_d.mask = bank_q[bank][r][c].mask | layers;
          bin_d.count = (total > VoteSumWidth'(CountMax)) ? CountWidth'(CountMax)
              : total[CountWidth-1:0];
        end

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            bank_q[bank][r][c] <= '0;
          end else if (clear) begin
            bank_q[bank][r][c] <= '0;
          end else if (|hit) begin
            bank_q[bank][r][c] <= bin_d;
          end
        end
      end
    end
  end

  // scanned row to the peak finder
  logic row_valid_q;
  logic row_parity_q;
  logic [RowWidth-1:0] row_index_q;
  bin_t [Cols-1:0] row_bins_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= scan_read && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_read) begin
      row_parity_q <= scan_bank;
      row_index_q  <= RowWidth'(scan_row);
      row_bins_q   <= bank_q[scan_bank][scan_row];
    end
  end

  assign acc_peak_row_valid_o  = row_valid_q;
  assign acc_peak_row_parity_o = row_parity_q;
  assign acc_peak_row_index_o  = row_index_q;
  assign acc_peak_row_bins_o   = row_bins_q;

endmodule
