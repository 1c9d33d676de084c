module bht_peak_finder_chk
  import bht_pkg::*;
#(
    parameter int unsigned Cols = NumCols,
    parameter int unsigned Cands = NumCands,
    localparam int unsigned RankWidth = $clog2(Cols) + 1,
    localparam int unsigned FillWidth = $clog2(Cands + 1),
    localparam int unsigned NumParities = 2
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic [       Cols-1:0]            peak_s4,
    input logic                              valid_s4,
    input logic [  RankWidth-1:0]            total_s5,
    input logic                              valid_s5,
    input logic                              last_row,
    input logic [  FillWidth-1:0]            fill_q,
    input logic [NumParities-1:0][Cands-1:0] list_valid_q,
    input logic [NumParities-1:0]            overflow_q,
    input logic                              peak_reg_overflow_o
);

  fill_within_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fill_q) <= Cands)
  else $error("%m: fill count %0d past the list", fill_q);

  row_peaks_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s5 |-> 32'(total_s5) <= (Cols + 1) / 2)
  else $error("%m: %0d peaks in one row", total_s5);

  no_adjacent_peaks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s4 |-> (peak_s4 & (peak_s4 >> 1)) == '0)
  else $error("%m: adjacent peaks in one row");

  overflow_at_event_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) peak_reg_overflow_o |-> $past(
      valid_s5 && last_row
  ))
  else $error("%m: overflow pulse outside the last row");

  for (genvar parity = 0; parity < NumParities; parity++) begin : g_parity
    at_most_cands :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        list_valid_q[parity]
    ) <= Cands)
    else $error("%m: more than %0d candidates", Cands);

    list_is_packed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (list_valid_q[parity] & (list_valid_q[parity] + 1'b1)) == '0)
    else $error("%m: candidate list of parity %0d has a gap", parity);

    overflow_means_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        overflow_q[parity] |-> &list_valid_q[parity])
    else $error("%m: overflow with a list of parity %0d not full", parity);
  end

endmodule

bind bht_peak_finder bht_peak_finder_chk #(
    .Cols (Cols),
    .Cands(Cands)
) u_chk (.*);
