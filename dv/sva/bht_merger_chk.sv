module bht_merger_chk
  import bht_pkg::*;
#(
    parameter int unsigned Pipes = bht_pkg::NumPipes,
    parameter int unsigned Sectors = bht_pkg::NumSectors,
    parameter int unsigned Candidates = bht_pkg::NumCands,
    parameter int unsigned OutLinks = bht_pkg::NumOutLinks
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // only the start bits are checked
    // verilator lint_off UNUSEDSIGNAL
    input sched_t sched_merge_i,
    input sched_t sched_rank_i,
    // verilator lint_on UNUSEDSIGNAL
    input track_lane_t [Pipes-1:0] line_merge_track_i,
    input logic [2:0] merge_reg_owner_drop_o,

    input logic intake_live,
    input logic intake_busy_q,
    input logic [Pipes-1:0][$clog2(Sectors*Candidates)-1:0] lane_addr,
    input logic rank_start,
    input logic rank_busy_q,
    input logic [OutLinks-1:0] rank_valid_s2,
    input logic [OutLinks-1:0][$clog2(Sectors*Candidates)-1:0] rank_s2,
    input logic rank_parity_s2,
    input merge_summary_t [1:0] summary_q
);

  localparam int unsigned NumTracks = Sectors * Candidates;
  localparam int unsigned AddrWidth = $clog2(NumTracks);
  localparam int unsigned CandWidth = $clog2(Candidates);

  // ranks written since the last rank start
  logic [NumTracks-1:0] taken_q;
  logic [NumTracks-1:0] taken_now;
  logic [ OutLinks-1:0] rank_clash;

  always_comb begin
    taken_now  = '0;
    rank_clash = '0;
    for (int lane = 0; lane < OutLinks; lane++) begin
      if (rank_valid_s2[lane]) begin
        rank_clash[lane] = taken_q[rank_s2[lane]] | taken_now[rank_s2[lane]];
        taken_now[rank_s2[lane]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (rank_start || flush_i) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q | taken_now;
    end
  end

  no_shared_rank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rank_clash == '0)
  else $error("two kept tracks share a rank");

  for (genvar lane = 0; lane < OutLinks; lane++) begin : g_lane
    rank_below_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rank_valid_s2[lane] |->
        8'(rank_s2[lane]) < summary_q[rank_parity_s2].event_tracks)
    else $error("rank beyond the track count");
  end

  for (genvar pipe = 0; pipe < Pipes; pipe++) begin : g_pipe
    track_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        line_merge_track_i[pipe].track.valid |-> intake_live)
    else $error("track outside the intake window");

    track_at_its_address :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
        line_merge_track_i[pipe].track.valid |->
        {line_merge_track_i[pipe].sector, line_merge_track_i[pipe].cand} ==
        (AddrWidth + 4 - CandWidth)'(lane_addr[pipe]))
    else $error("track sector or candidate differs from its intake cycle");
  end

  intake_done_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_merge_i.start |-> !intake_busy_q)
  else $error("intake start while the previous intake runs");

  rank_done_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_rank_i.start |-> !rank_busy_q)
  else $error("rank start while the previous ranking runs");

  owner_drops_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(merge_reg_owner_drop_o) <= Pipes)
  else $error("more ownership drops than pipes");

endmodule

bind bht_merger bht_merger_chk #(
    .Pipes     (Pipes),
    .Sectors   (Sectors),
    .Candidates(Candidates),
    .OutLinks  (OutLinks)
) u_chk (.*);
