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
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input logic                                                     flush_i,
    input sched_t                                                   sched_dist_in_i,
    input sched_t                                                   sched_fill_i,
    input cfg_t                                                     sched_dist_in_cfg_i,
    input geom_stub_t   [        NumLanes-1:0]                      geom_dist_stub_i,
    input logic                                                     intake_open,
    input logic                                                     dist_sector_pop_valid_o,
    input logic         [                 1:0]                      dist_sector_pop_index_o,
    input logic         [WindowCycleWidth-1:0]                      dist_sector_pop_addr_o,
    input sector_stub_t [      NumSectors-1:0][           1:0]      dist_sector_pop_stub_o,
    input logic         [      NumSectors-1:0]                      dist_sector_truncated_o,
    input logic         [      NumSectors-1:0][           3:0]      dist_reg_trunc_o,
    input logic                                                     open_s3,
    input logic                                                     first_s3,
    input logic         [                 1:0]                      number_s3,
    input logic         [        NumLanes-1:0][NumSectors-1:0]      member_s3,
    input logic         [      NumSectors-1:0][  NumLanes-1:0]      sector_accepted,
    input logic         [      NumSectors-1:0][  PopWidth-1:0]      sector_pop_count,
    input logic         [      NumSectors-1:0][ FillWidth-1:0]      sector_fill,
    input logic         [      NumSectors-1:0][  NumReads-1:0][1:0] head_tag,
    input logic                                                     window_open,
    input logic         [     WindowWidth-1:0]                      window_cycle,
    input logic         [                 1:0]                      window_index,
    input logic         [      NumSectors-1:0]                      window_discard,
    input logic                                                     window_drop,
    input logic                                                     window_keep
);

  // per event bookkeeping by the parity of the schedule index
  logic parity_s3;
  logic window_parity;

  assign parity_s3 = number_s3[0];
  assign window_parity = window_index[0];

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
          head_tag[sector][sector_pop_count[sector][0]] == window_index;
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

  // the pop ports show the decisions of the cycle before
  logic window_open_q;
  logic [WindowWidth-1:0] window_cycle_q;
  logic [NumSectors-1:0][PopWidth-1:0] decided_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_open_q   <= 1'b0;
      window_cycle_q  <= '0;
      decided_count_q <= '0;
    end else if (flush_i) begin
      window_open_q   <= 1'b0;
      window_cycle_q  <= '0;
      decided_count_q <= '0;
    end else begin
      window_open_q   <= window_open;
      window_cycle_q  <= window_cycle;
      decided_count_q <= sector_pop_count;
    end
  end

  window_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dist_sector_pop_valid_o == window_open_q &&
      (!window_open_q || 32'(dist_sector_pop_addr_o) == 32'(window_cycle_q)));

  // the schedule's fill start meets window cycle 0 at the pop ports
  fill_start_at_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_fill_i.start == (dist_sector_pop_valid_o && dist_sector_pop_addr_o == '0) &&
      (!sched_fill_i.start || dist_sector_pop_index_o == sched_fill_i.index[1:0]));

  window_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !window_open || 32'(window_cycle) < WindowCycles);

  for (genvar sector = 0; sector < NumSectors; sector++) begin : g_sector
    pop_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dist_sector_pop_stub_o[sector][0].valid || dist_sector_pop_valid_o);

    pop_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dist_sector_pop_stub_o[sector][1].valid || dist_sector_pop_stub_o[sector][0].valid);

    pop_own_event_0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sector_pop_count[sector] == '0 || head_tag[sector][0] == window_index);

    pop_own_event_1 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(sector_pop_count[sector]) < 2 || head_tag[sector][1] == window_index);

    // an entry of an earlier event is dropped only after an upset
    no_discard :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !window_discard[sector]);

    pop_port_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dist_sector_pop_stub_o[sector][0].valid == (decided_count_q[sector] != '0) &&
      dist_sector_pop_stub_o[sector][1].valid == (32'(decided_count_q[sector]) >= 2));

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

    // the drop at the end of a window finds only the next event's copies written so far
    nothing_dropped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !window_drop || 32'(sector_fill[sector]) - 32'(sector_pop_count[sector]) ==
          ((window_keep && !first_s3) ? accepted_q[!window_parity][sector] : 0));
  end

  // one watched stub followed into every sector, for any choice of stub: it leaves once
  // to each sector whose margins it lies in, unless the cap truncates it, unchanged and
  // behind exactly the copies that entered before it
  localparam int unsigned TallyWidth = 10;
  localparam int unsigned MemberStage = 3;

  typedef logic [TallyWidth-1:0] tally_t;

  function automatic logic [NumSectors-1:0] members_of(geom_stub_t stub, cfg_t cfg);
    logic [NumPhiSectors-1:0] phi_in;
    logic [NumEtaSectors-1:0] eta_in;
    logic [NumSectors-1:0] members;
    int phi;
    int radius;
    int z_scaled;
    int bound;
    phi = int'(stub.phi);
    radius = int'(stub.radius);
    z_scaled = int'(stub.z) * (1 << TanlFrac);
    phi_in[0] = phi < int'(cfg.phi_boundary) + int'(cfg.phi_margin);
    phi_in[1] = phi >= int'(cfg.phi_boundary) - int'(cfg.phi_margin);
    for (int eta = 0; eta < NumEtaSectors; eta++) begin
      eta_in[eta] = 1'b1;
      if (eta > 0) begin
        bound = int'($signed(cfg.eta_boundary[(eta>0)?eta-1 : 0])) - int'(cfg.eta_margin);
        if (z_scaled < bound * radius) eta_in[eta] = 1'b0;
      end
      if (eta < NumEtaSectors - 1) begin
        bound = int'($signed(cfg.eta_boundary[(eta<NumEtaSectors-1)?eta : 0])) +
            int'(cfg.eta_margin);
        if (z_scaled >= bound * radius) eta_in[eta] = 1'b0;
      end
    end
    for (int sector = 0; sector < NumSectors; sector++) begin
      members[sector] = stub.valid && phi_in[sector%NumPhiSectors] && eta_in[sector/NumPhiSectors];
    end
    return members;
  endfunction

`ifdef FORMAL_DIST_WATCH
  // the conservation proof's harness gives a free constant id and a free pick
  stub_id_t watch_id;
  logic watch_pick;

  assign watch_id   = dist_top.watch_id;
  assign watch_pick = dist_top.watch_pick;
`elsif FORMAL
  stub_id_t watch_id;
  logic watch_pick;

  assign watch_id   = '0;
  assign watch_pick = 1'b0;
`else
  // simulation watches another stub id between intake events
  stub_id_t watch_id;
  logic watch_pick;

  assign watch_pick = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_id <= '0;
    end else if (!intake_open) begin
      watch_id <= watch_id + stub_id_t'(37);
    end
  end
`endif

  // the stubs that entered, three cycles back at the membership stage
  logic entering;
  logic [NumLanes-1:0] lane_watched;
  logic [1:0] intake_index_q;
  logic [1:0] intake_index;
  logic [MemberStage:1] start_pipe_q;
  logic [MemberStage:1][NumLanes-1:0] valid_pipe_q;
  geom_stub_t [MemberStage:1][NumLanes-1:0] stub_pipe_q;
  cfg_t [MemberStage:1] cfg_pipe_q;

  assign entering = intake_open && !flush_i;
  assign intake_index = sched_dist_in_i.start ? sched_dist_in_i.index : intake_index_q;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_watched[lane] = entering && geom_dist_stub_i[lane].valid &&
          geom_dist_stub_i[lane].link == watch_id.link &&
          geom_dist_stub_i[lane].index == watch_id.index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_index_q <= '0;
      start_pipe_q   <= '0;
      valid_pipe_q   <= '0;
    end else if (flush_i) begin
      start_pipe_q <= '0;
      valid_pipe_q <= '0;
    end else begin
      intake_index_q <= intake_index;
      start_pipe_q   <= {start_pipe_q[MemberStage-1:1], sched_dist_in_i.start};
      for (int lane = 0; lane < NumLanes; lane++) begin
        valid_pipe_q[1][lane] <= entering && geom_dist_stub_i[lane].valid;
      end
      valid_pipe_q[MemberStage:2] <= valid_pipe_q[MemberStage-1:1];
    end
  end

  always_ff @(posedge clk_i) begin
    stub_pipe_q <= {stub_pipe_q[MemberStage-1:1], geom_dist_stub_i};
    cfg_pipe_q  <= {cfg_pipe_q[MemberStage-1:1], sched_dist_in_cfg_i};
  end

  // each stub goes to its home sector and to every sector whose margin it lies in
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_member
    membership_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        member_s3[lane] == (valid_pipe_q[MemberStage][lane] ?
            members_of(
        stub_pipe_q[MemberStage][lane], cfg_pipe_q[MemberStage]
    ) : '0));
  end

  // copies offered so far in the event, lanes in order
  tally_t [NumLanes:0][NumSectors-1:0] ahead;
  tally_t [NumSectors-1:0] offered_run_q;
  logic [NumSectors-1:0][3:0] trunc_expect_q;

  always_comb begin
    for (int sector = 0; sector < NumSectors; sector++) begin
      ahead[0][sector] = start_pipe_q[MemberStage] ? '0 : offered_run_q[sector];
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int sector = 0; sector < NumSectors; sector++) begin
        ahead[lane+1][sector] = ahead[lane][sector] + tally_t'(member_s3[lane][sector]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_run_q  <= '0;
      trunc_expect_q <= '0;
    end else if (flush_i) begin
      offered_run_q  <= '0;
      trunc_expect_q <= '0;
    end else begin
      offered_run_q <= ahead[NumLanes];
      for (int sector = 0; sector < NumSectors; sector++) begin
        tally_t accepted_ahead;
        tally_t accepted_after;
        accepted_ahead = (ahead[0][sector] < tally_t'(Cap)) ? ahead[0][sector] : tally_t'(Cap);
        accepted_after = (ahead[NumLanes][sector] < tally_t'(Cap)) ? ahead[NumLanes][sector] :
            tally_t'(Cap);
        trunc_expect_q[sector] <= 4'(ahead[NumLanes][sector] - ahead[0][sector] -
                                     (accepted_after - accepted_ahead));
      end
    end
  end

  // every copy beyond the cap is counted in the cycle after its acceptance decision
  truncation_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dist_reg_trunc_o == trunc_expect_q);

  // copies at the pop ports of each sector since the current fill window opened there
  tally_t [NumSectors-1:0] window_pops_q;
  tally_t [NumSectors-1:0] pops_before;
  tally_t [NumSectors-1:0] port_count;

  always_comb begin
    for (int sector = 0; sector < NumSectors; sector++) begin
      pops_before[sector] = (dist_sector_pop_valid_o && dist_sector_pop_addr_o != '0) ?
          window_pops_q[sector] : '0;
      port_count[sector] = tally_t'(dist_sector_pop_stub_o[sector][0].valid) +
          tally_t'(dist_sector_pop_stub_o[sector][1].valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_pops_q <= '0;
    end else begin
      for (int sector = 0; sector < NumSectors; sector++) begin
        window_pops_q[sector] <= pops_before[sector] + port_count[sector];
      end
    end
  end

  // watch states: idle, entered and not yet decided, decided
  localparam logic [1:0] WatchIdle = 2'd0;
  localparam logic [1:0] WatchEnter = 2'd1;
  localparam logic [1:0] WatchDecided = 2'd2;

  logic [1:0] watch_state_q;
  logic [MemberStage:1] watch_stage_q;
  logic [1:0] watch_index_q;
  stub_id_t watch_id_q;
  logic [$clog2(NumLanes+1)-1:0] watch_lane_q;
  logic id_seen_q;
  logic watch_start;
  logic watch_twice;
  logic watch_decide;
  logic in_window;
  logic window_end;
  logic [NumSectors-1:0] expect_member_q;
  tally_t [NumSectors-1:0] expect_pos_q;
  sector_stub_t [NumSectors-1:0] expect_copy_q;
  sector_stub_t [NumSectors-1:0] expect_copy_d;
  logic [NumSectors-1:0] found_q;
  logic [NumSectors-1:0][NumReads-1:0] match;

  // a stub id seen twice in one event leaves that event unwatched
  assign watch_start = watch_state_q == WatchIdle && watch_pick && |lane_watched &&
      !(id_seen_q && !sched_dist_in_i.start) && $countones(
      lane_watched
  ) == 1;
  assign watch_twice = watch_state_q != WatchIdle && |lane_watched && !sched_dist_in_i.start &&
      intake_index == watch_index_q;
  assign watch_decide = watch_state_q == WatchEnter && watch_stage_q[MemberStage];

  always_comb begin
    expect_copy_d = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (lane_watched[lane]) begin
        for (int sector = 0; sector < NumSectors; sector++) begin
          expect_copy_d[sector] = '{
              valid: 1'b1,
              link: geom_dist_stub_i[lane].link,
              index: geom_dist_stub_i[lane].index,
              layer: geom_dist_stub_i[lane].layer,
              radius: geom_dist_stub_i[lane].radius,
              phi:
              LocalPhiWidth
              '(
              geom_dist_stub_i[lane].phi
              ) -
              LocalPhiWidth
              '(
              sched_dist_in_cfg_i.phi_origin[sector%NumPhiSectors]
              ),
              z: geom_dist_stub_i[lane].z,
              col_lo: geom_dist_stub_i[lane].col_lo,
              col_hi: geom_dist_stub_i[lane].col_hi
          };
        end
      end
    end
  end

  // the window of the watched event can open before its last stubs enter
  assign in_window = watch_state_q != WatchIdle && dist_sector_pop_valid_o &&
      dist_sector_pop_index_o == watch_index_q;
  assign window_end = watch_state_q == WatchDecided && in_window &&
      32'(dist_sector_pop_addr_o) == WindowCycles - 1;

  always_comb begin
    for (int sector = 0; sector < NumSectors; sector++) begin
      for (int read = 0; read < NumReads; read++) begin
        match[sector][read] = in_window && dist_sector_pop_stub_o[sector][read].valid &&
            dist_sector_pop_stub_o[sector][read].link == watch_id_q.link &&
            dist_sector_pop_stub_o[sector][read].index == watch_id_q.index;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_state_q <= WatchIdle;
      watch_stage_q <= '0;
      id_seen_q     <= 1'b0;
    end else if (flush_i) begin
      watch_state_q <= WatchIdle;
      watch_stage_q <= '0;
      id_seen_q     <= 1'b0;
    end else begin
      if (entering) begin
        id_seen_q <= (id_seen_q && !sched_dist_in_i.start) || |lane_watched;
      end
      watch_stage_q <= {watch_stage_q[MemberStage-1:1], watch_start};
      if (watch_start) begin
        watch_state_q <= WatchEnter;
      end else if (watch_twice || window_end) begin
        watch_state_q <= WatchIdle;
      end else if (watch_decide) begin
        watch_state_q <= WatchDecided;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_start) begin
      watch_index_q   <= intake_index;
      watch_id_q      <= watch_id;
      expect_copy_q   <= expect_copy_d;
      expect_member_q <= '0;
      found_q         <= '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (lane_watched[lane]) begin
          watch_lane_q <= $bits(watch_lane_q)'(lane);
        end
      end
    end else begin
      if (watch_decide) begin
        for (int sector = 0; sector < NumSectors; sector++) begin
          expect_member_q[sector] <= member_s3[watch_lane_q][sector] &&
              ahead[watch_lane_q][sector] < tally_t'(Cap);
          expect_pos_q[sector] <= ahead[watch_lane_q][sector];
        end
      end
      for (int sector = 0; sector < NumSectors; sector++) begin
        found_q[sector] <= found_q[sector] || |match[sector];
      end
    end
  end

  for (genvar sector = 0; sector < NumSectors; sector++) begin : g_watch
    for (genvar read = 0; read < NumReads; read++) begin : g_read
      watched_copy_in_place :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !match[sector][read] ||
          (expect_member_q[sector] && pops_before[sector] + tally_t'(read) == expect_pos_q[sector] &&
           dist_sector_pop_stub_o[sector][read] == expect_copy_q[sector]));
    end

    watched_copy_left :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !window_end || (found_q[sector] || |match[sector]) == expect_member_q[sector])
    else
      $error(
          "stub %0d:%0d of event %0d, expected %b at %0d, found %b after %0d pops",
          watch_id_q.link,
          watch_id_q.index,
          watch_index_q,
          expect_member_q[sector],
          expect_pos_q[sector],
          found_q[sector],
          pops_before[sector]
      );
  end

endmodule
// verilator lint_on SYNCASYNCNET

bind bht_distributor bht_distributor_chk #(
    .NumLanes    (NumLanes),
    .Cap         (Cap),
    .FifoDepth   (FifoDepth),
    .WindowCycles(WindowCycles)
) u_chk (.*);
