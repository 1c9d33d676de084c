module bht_accumulator_chk
  import bht_pkg::*;
#(
    parameter int unsigned Cols = NumCols,
    parameter int unsigned Rows = NumRows,
    parameter int unsigned Lanes = 2,
    localparam int unsigned RowBits = $clog2(Rows),
    localparam int unsigned NumBanks = 2
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            flush_i,
    input logic [NumBanks-1:0][    Lanes-1:0][   Cols-1:0] hit_s6,
    input logic [   Lanes-1:0][     Cols-1:0][RowBits-1:0] row_s6,
    input logic [   Lanes-1:0][NumLayers-1:0]              layer_s6,
    input logic                                            scan_read,
    input logic [ RowBits-1:0]                             scan_row,
    input logic                                            scan_bank,
    input bin_t [NumBanks-1:0][     Rows-1:0][   Cols-1:0] bank_q
);

  localparam int unsigned VoteWidth = 8;

  // shadow of every bin, votes counted without saturation
  logic [NumLayers-1:0] shadow_mask_q [NumBanks][Rows][Cols];
  logic [VoteWidth-1:0] shadow_votes_q[NumBanks][Rows][Cols];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_shadow_bank
    for (genvar r = 0; r < Rows; r++) begin : g_shadow_row
      for (genvar c = 0; c < Cols; c++) begin : g_shadow_col
        logic clear;
        logic [NumLayers-1:0] mask_d;
        logic [VoteWidth-1:0] votes_d;

        assign clear = flush_i || (scan_read && scan_bank == bank[0] && scan_row == RowBits'(r));

        always_comb begin
          mask_d  = shadow_mask_q[bank][r][c];
          votes_d = shadow_votes_q[bank][r][c];
          for (int lane = 0; lane < Lanes; lane++) begin
            if (hit_s6[bank][lane][c] && row_s6[lane][c] == RowBits'(r)) begin
              mask_d = mask_d | layer_s6[lane];
              if (votes_d != '1) votes_d = votes_d + 1'b1;
            end
          end
        end

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            shadow_mask_q[bank][r][c]  <= '0;
            shadow_votes_q[bank][r][c] <= '0;
          end else if (clear) begin
            shadow_mask_q[bank][r][c]  <= '0;
            shadow_votes_q[bank][r][c] <= '0;
          end else begin
            shadow_mask_q[bank][r][c]  <= mask_d;
            shadow_votes_q[bank][r][c] <= votes_d;
          end
        end
      end
    end
  end

  logic mask_mismatch;
  logic count_mismatch;

  always_comb begin
    mask_mismatch  = 1'b0;
    count_mismatch = 1'b0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int r = 0; r < Rows; r++) begin
        for (int c = 0; c < Cols; c++) begin
          if (bank_q[bank][r][c].mask != shadow_mask_q[bank][r][c]) begin
            mask_mismatch = 1'b1;
          end
          if (32'(bank_q[bank][r][c].count) != ((shadow_votes_q[bank][r][c] > VoteWidth'(CountMax))
              ? CountMax : 32'(shadow_votes_q[bank][r][c]))) begin
            count_mismatch = 1'b1;
          end
        end
      end
    end
  end

  mask_is_or_of_votes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mask_mismatch)
  else $error("%m: a bin mask differs from the OR of its votes");

  count_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_mismatch)
  else $error("%m: a bin count differs from its saturated vote count");

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    // checked at the read-modify-write stage
    no_vote_during_scan :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(|hit_s6[bank] && scan_read && scan_bank == bank[0]))
    else $error("%m: bank %0d voted and scanned in one cycle", bank);
  end

endmodule

bind bht_accumulator bht_accumulator_chk #(
    .Cols (Cols),
    .Rows (Rows),
    .Lanes(Lanes)
) u_chk (.*);
