// the assertions sample the reset that the unit uses asynchronously
// verilator lint_off SYNCASYNCNET
module bht_distributor_chk
  import bht_pkg::*;
#(
    parameter int unsigned NumLanes = NumPairs,
    parameter int unsigned Cap = SectorCap,
    parameter int unsigned FifoDepth = SectorFifoDepth,
    parameter int unsigned WindowCycles = Period,
    localparam int unsigned NumReads = 2,
    localparam int unsigned WindowWidth = $clog2(WindowCycles),
    localparam int unsigned FillWidth = $clog2(FifoDepth + 1),
    localparam int unsigned PopWidth = $clog2(NumReads + 1)
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           flush_i,
    input logic                                           dist_sector_pop_valid_o,
    input sector_stub_t [ NumSectors-1:0][           1:0] dist_sector_pop_stub_o,
    input logic         [ NumSectors-1:0]                 dist_sector_truncated_o,
    input logic         [ NumSectors-1:0][           3:0] dist_reg_trunc_o,
    input logic                                           open_s3,
    input logic                                           first_s3,
    input logic                                           parity_s3,
    input logic         [   NumLanes-1:0][NumSectors-1:0] member_s3,
    input logic         [ NumSectors-1:0][  NumLanes-1:0] sector_accepted,
    input logic         [ NumSectors-1:0][  PopWidth-1:0] sector_pop_count,
    input logic         [ NumSectors-1:0][ FillWidth-1:0] sector_fill,
    input logic         [ NumSectors-1:0][  NumReads-1:0] head_parity,
    input logic                                           window_open,
    input logic         [WindowWidth-1:0]                 window_cycle,
    input logic                                           window_parity
);

  // per event parity and sector: copies offered, accepted, truncated and popped
  logic [1:0] tracked_q;
  logic trunc_open_q;
  logic trunc_parity_q;
  int unsigned offered_q[2][NumSectors];
  int unsigned accepted_q[2][NumSectors];
  int unsigned truncated_q[2][NumSectors];
  int unsigned popped_q[2][NumSectors];
  int unsigned offered_now[NumSectors];
  int unsigned accepted_now[NumSectors];
  logic window_last;
  logic [NumSectors-1:0] leftover;

  assign window_last = window_open && window_cycle == WindowWidth'(WindowCycles - 1);

  always_comb begin
    for (int sector = 0; sector < NumSectors; sector++) begin
      offered_now[sector]  = 0;
      accepted_now[sector] = 0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        offered_now[sector] += 32'(member_s3[lane][sector]);
        accepted_now[sector] += 32'(sector_accepted[sector][lane]);
      end
    end
  end

  // an entry of the window's event still at a read port after the last pop
  always_comb begin
    for (int sector = 0; sector < NumSectors; sector++) begin
      leftover[sector] = window_last && sector_pop_count[sector] < PopWidth'(NumReads) &&
          sector_fill[sector] > FillWidth'(sector_pop_count[sector]) &&
          head_parity[sector][sector_pop_count[sector][0]] == window_parity;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q      <= '0;
      trunc_open_q   <= 1'b0;
      trunc_parity_q <= 1'b0;
      for (int parity = 0; parity < 2; parity++) begin
        for (int sector = 0; sector < NumSectors; sector++) begin
          offered_q[parity][sector]   <= 0;
          accepted_q[parity][sector]  <= 0;
          truncated_q[parity][sector] <= 0;
          popped_q[parity][sector]    <= 0;
        end
      end
    end else if (flush_i) begin
      tracked_q    <= '0;
      trunc_open_q <= 1'b0;
    end else begin
      trunc_open_q   <= open_s3;
      trunc_parity_q <= parity_s3;
      if (first_s3) begin
        tracked_q[parity_s3] <= 1'b1;
      end
      for (int sector = 0; sector < NumSectors; sector++) begin
        if (open_s3) begin
          offered_q[parity_s3][sector]  <= (first_s3 ? 0 : offered_q[parity_s3][sector]) +
              offered_now[sector];
          accepted_q[parity_s3][sector] <= (first_s3 ? 0 : accepted_q[parity_s3][sector]) +
              accepted_now[sector];
          popped_q[parity_s3][sector] <= first_s3 ? 0 : popped_q[parity_s3][sector];
        end
        if (first_s3) begin
          truncated_q[parity_s3][sector] <= 0;
        end
        if (trunc_open_q) begin
          truncated_q[trunc_parity_q][sector] <= truncated_q[trunc_parity_q][sector] +
              32'(dist_reg_trunc_o[sector]);
        end
        if (window_open) begin
          popped_q[window_parity][sector] <= popped_q[window_parity][sector] +
              32'(sector_pop_count[sector]);
        end
      end
    end
  end

  for (genvar sector = 0; sector < NumSectors; sector++) begin : g_sector
    pop_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dist_sector_pop_stub_o[sector][0].valid || dist_sector_pop_valid_o);

    pop_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dist_sector_pop_stub_o[sector][1].valid || dist_sector_pop_stub_o[sector][0].valid);

    pop_own_event_0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dist_sector_pop_stub_o[sector][0].valid || head_parity[sector][0] == window_parity);

    pop_own_event_1 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dist_sector_pop_stub_o[sector][1].valid || head_parity[sector][1] == window_parity);

    pop_not_beyond_accepted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(window_open && tracked_q[window_parity]) ||
      popped_q[window_parity][sector] + 32'(sector_pop_count[sector]) <=
          accepted_q[window_parity][sector]);

    accepted_within_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      accepted_q[0][sector] <= Cap && accepted_q[1][sector] <= Cap);

    conservation :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(window_last && tracked_q[window_parity]) ||
      offered_q[window_parity][sector] ==
          accepted_q[window_parity][sector] + truncated_q[window_parity][sector]);

    truncation_only_beyond_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(window_last && tracked_q[window_parity] && truncated_q[window_parity][sector] != 0) ||
      accepted_q[window_parity][sector] == Cap);

    truncation_flag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(window_last && tracked_q[window_parity]) ||
      dist_sector_truncated_o[sector] == (truncated_q[window_parity][sector] != 0));

    window_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(window_last && tracked_q[window_parity]) ||
      popped_q[window_parity][sector] + 32'(sector_pop_count[sector]) ==
          accepted_q[window_parity][sector]);

    nothing_left_behind :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !leftover[sector]);
  end

endmodule
// verilator lint_on SYNCASYNCNET

bind bht_distributor bht_distributor_chk #(
    .NumLanes    (NumLanes),
    .Cap         (Cap),
    .FifoDepth   (FifoDepth),
    .WindowCycles(WindowCycles)
) u_chk (.*);
