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

  // banks, stored as bit planes over the rows with one set per column
  // packed, so the planes stay flops and never become a memory in synthesis
  logic [NumBanks-1:0][Cols-1:0][NumLayers-1:0][Rows-1:0] mask_plane_q;
  logic [NumBanks-1:0][Cols-1:0][CountWidth-1:0][Rows-1:0] count_plane_q;
  logic [Lanes-1:0][Cols-1:0][Rows-1:0] row_onehot;
  logic [Rows-1:0] scan_onehot;

  // the count saturates where all its bits are set
  if (CountMax != (1 << CountWidth) - 1) begin : g_count_check
    $error("bht_accumulator: CountMax must be all ones in CountWidth bits");
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_onehot
    for (genvar c = 0; c < Cols; c++) begin : g_col
      assign row_onehot[lane][c] = Rows'(1) << row_s6[lane][c];
    end
  end

  assign scan_onehot = Rows'(1) << scan_row;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic clear_any;
    logic [Rows-1:0] clear_rows;

    assign clear_any  = flush_i || (scan_read && (scan_bank == bank[0]));
    assign clear_rows = flush_i ? '1 : (clear_any ? scan_onehot : '0);

    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [Lanes-1:0] lane_hit;
      logic [Lanes-1:0][Rows-1:0] vote_rows;
      logic [NumLayers-1:0][Rows-1:0] mask_d;
      logic [CountWidth-1:0][Rows-1:0] count_d;
      logic update;

      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        assign lane_hit[lane]  = hit_s6[bank][lane][c];
        assign vote_rows[lane] = lane_hit[lane] ? row_onehot[lane][c] : '0;
      end

      // mask, or of the voting layers
      always_comb begin
        for (int layer = 0; layer < NumLayers; layer++) begin
          mask_d[layer] = mask_plane_q[bank][c][layer];
          for (int lane = 0; lane < Lanes; lane++) begin
            if (layer_s6[lane][layer]) begin
              mask_d[layer] = mask_d[layer] | vote_rows[lane];
            end
          end
          mask_d[layer] = mask_d[layer] & ~clear_rows;
        end
      end

      // count, one saturating increment per lane
      always_comb begin
        logic [Rows-1:0] full;
        logic [Rows-1:0] carry;
        logic [Rows-1:0] sum;
        for (int bit_index = 0; bit_index < CountWidth; bit_index++) begin
          count_d[bit_index] = count_plane_q[bank][c][bit_index];
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          full = '1;
          for (int bit_index = 0; bit_index < CountWidth; bit_index++) begin
            full = full & count_d[bit_index];
          end
          carry = vote_rows[lane] & ~full;
          for (int bit_index = 0; bit_index < CountWidth; bit_index++) begin
            sum = count_d[bit_index] ^ carry;
            carry = count_d[bit_index] & carry;
            count_d[bit_index] = sum;
          end
        end
        for (int bit_index = 0; bit_index < CountWidth; bit_index++) begin
          count_d[bit_index] = count_d[bit_index] & ~clear_rows;
        end
      end

      assign update = clear_any || (|lane_hit);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (int layer = 0; layer < NumLayers; layer++) begin
            mask_plane_q[bank][c][layer] <= '0;
          end
          for (int bit_index = 0; bit_index < CountWidth; bit_index++) begin
            count_plane_q[bank][c][bit_index] <= '0;
          end
        end else if (update) begin
          for (int layer = 0; layer < NumLayers; layer++) begin
            mask_plane_q[bank][c][layer] <= mask_d[layer];
          end
          for (int bit_index = 0; bit_index < CountWidth; bit_index++) begin
            count_plane_q[bank][c][bit_index] <= count_d[bit_index];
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
      for (int c = 0; c < Cols; c++) begin
        for (int layer = 0; layer < NumLayers; layer++) begin
          row_bins_q[c].mask[layer] <= mask_plane_q[scan_bank][c][layer][scan_row];
        end
        for (int bit_index = 0; bit_index < CountWidth; bit_index++) begin
          row_bins_q[c].count[bit_index] <= count_plane_q[scan_bank][c][bit_index][scan_row];
        end
      end
    end
  end

  assign acc_peak_row_valid_o  = row_valid_q;
  assign acc_peak_row_parity_o = row_parity_q;
  assign acc_peak_row_index_o  = row_index_q;
  assign acc_peak_row_bins_o   = row_bins_q;

endmodule
