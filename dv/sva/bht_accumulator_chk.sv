module bht_accumulator_chk
  import bht_pkg::*;
#(
    parameter int unsigned Cols = NumCols,
    parameter int unsigned Rows = NumRows,
    parameter int unsigned Lanes = 2,
    localparam int unsigned RowBits = $clog2(Rows),
    localparam int unsigned NumBanks = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic [NumBanks-1:0][Lanes-1:0][Cols-1:0] hit_s6,
    input logic [Lanes-1:0][Cols-1:0][RowBits-1:0] row_s6,
    input logic [Lanes-1:0][NumLayers-1:0] layer_s6,
    input logic scan_read,
    input logic [RowBits-1:0] scan_row,
    input logic scan_bank,
    input logic [NumBanks-1:0][Cols-1:0][NumLayers-1:0][Rows-1:0] mask_plane_q,
    input logic [NumBanks-1:0][Cols-1:0][CountWidth-1:0][Rows-1:0] count_plane_q
);

  // votes are counted up to 15, past the saturation point of the bins
  localparam int unsigned VoteBits = CountWidth + 1;

  logic [NumBanks-1:0][Cols-1:0] mask_mismatch;
  logic [NumBanks-1:0][Cols-1:0] count_mismatch;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic [Rows-1:0] clear_rows;

    assign clear_rows = flush_i ? '1
        : (scan_read && scan_bank == bank[0]) ? Rows'(1) << scan_row : '0;

    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [NumLayers-1:0][Rows-1:0] shadow_mask_q;
      logic [VoteBits-1:0][Rows-1:0] shadow_votes_q;
      logic [NumLayers-1:0][Rows-1:0] mask_d;
      logic [VoteBits-1:0][Rows-1:0] votes_d;
      logic [Rows-1:0] at_max;
      logic [CountWidth-1:0][Rows-1:0] expected_count;

      always_comb begin
        logic [Rows-1:0] onehot;
        logic [Rows-1:0] full;
        logic [Rows-1:0] carry;
        logic [Rows-1:0] sum;
        mask_d  = shadow_mask_q;
        votes_d = shadow_votes_q;
        for (int lane = 0; lane < Lanes; lane++) begin
          onehot = hit_s6[bank][lane][c] ? Rows'(1) << row_s6[lane][c] : '0;
          for (int layer = 0; layer < NumLayers; layer++) begin
            if (layer_s6[lane][layer]) mask_d[layer] = mask_d[layer] | onehot;
          end
          full = '1;
          for (int b = 0; b < VoteBits; b++) full = full & votes_d[b];
          carry = onehot & ~full;
          for (int b = 0; b < VoteBits; b++) begin
            sum = votes_d[b] ^ carry;
            carry = votes_d[b] & carry;
            votes_d[b] = sum;
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          shadow_mask_q  <= '0;
          shadow_votes_q <= '0;
        end else begin
          for (int layer = 0; layer < NumLayers; layer++) begin
            shadow_mask_q[layer] <= mask_d[layer] & ~clear_rows;
          end
          for (int b = 0; b < VoteBits; b++) begin
            shadow_votes_q[b] <= votes_d[b] & ~clear_rows;
          end
        end
      end

      // saturated count: seven or more votes read as seven
      always_comb begin
        at_max = '1;
        for (int b = 0; b < CountWidth; b++) at_max = at_max & shadow_votes_q[b];
        at_max = at_max | shadow_votes_q[VoteBits-1];
        for (int b = 0; b < CountWidth; b++) begin
          expected_count[b] = shadow_votes_q[b] | at_max;
        end
      end

      always_comb begin
        mask_mismatch[bank][c]  = 1'b0;
        count_mismatch[bank][c] = 1'b0;
        for (int layer = 0; layer < NumLayers; layer++) begin
          if (mask_plane_q[bank][c][layer] != shadow_mask_q[layer]) mask_mismatch[bank][c] = 1'b1;
        end
        for (int b = 0; b < CountWidth; b++) begin
          if (count_plane_q[bank][c][b] != expected_count[b]) count_mismatch[bank][c] = 1'b1;
        end
      end
    end

    // checked at the read-modify-write stage
    no_vote_during_scan :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(|hit_s6[bank] && scan_read && scan_bank == bank[0]))
    else $error("%m: bank %0d voted and scanned in one cycle", bank);
  end

  mask_is_or_of_votes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_mismatch == '0)
  else $error("%m: a bin mask differs from the OR of its votes");

  count_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_mismatch == '0)
  else $error("%m: a bin count differs from its saturated vote count");

endmodule

bind bht_accumulator bht_accumulator_chk #(
    .Cols (Cols),
    .Rows (Rows),
    .Lanes(Lanes)
) u_chk (.*);
