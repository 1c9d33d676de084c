module bht_associator_chk
  import bht_pkg::*;
#(
    parameter int unsigned SlotDepth = SectorCap / 2
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic                                               flush_i,
    input sched_t                                             sched_assoc_i,
    input logic                                               assoc_store_rd_en_o,
    input logic        [StubStoreAddrWidth-1:0]               assoc_store_rd_addr_o,
    input logic                                               line_sector_rd_parity_i,
    input logic        [    CandIndexWidth-1:0]               line_sector_rd_cand_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the bin is compared, stub slots are checked by the testbench
    input assoc_cand_t                                        sector_line_rd_data_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [                   1:0]               stub_we,
    input logic        [                   1:0]               hold_we,
    input candidate_t  [                   1:0][NumCands-1:0] cand_buf_q
);

  localparam int unsigned AgeWidth = 8;
  localparam int unsigned AgeMax = 2 ** AgeWidth - 1;
  localparam int unsigned ReadSpan = 2 * NumCands;
  localparam int unsigned HoldWrite = SlotDepth + LatAssoc - 2;
  // The last readers are the candidate reads up to T + 2 NumCands (the estimator reads one
  // cycle after the track line) and the merger's flag sample at T + LatEstimator (LatLine
  // without the estimator), with T two cycles after hold_we.
  localparam int unsigned ReadHold = ReadSpan + 2;
  localparam int unsigned SampleHold = ((LatEstimator > LatLine) ? LatEstimator : LatLine) + 2;
  localparam int unsigned HoldNeeded = (ReadHold > SampleHold) ? ReadHold : SampleHold;

  logic                                              live_q;
  logic       [          AgeWidth-1:0]               age_q;
  logic       [                   1:0]               index_q;
  logic       [                   1:0]               parity_seen_q;
  logic       [                   1:0][AgeWidth-1:0] parity_age_q;
  logic       [                   1:0]               hold_seen_q;
  logic       [                   1:0][AgeWidth-1:0] hold_age_q;
  logic                                              reading;
  logic       [StubStoreAddrWidth-1:0]               expected_addr;
  candidate_t                                        expected_bin;

  // run_q keeps the checks off until the checker state has seen a reset
  logic                                              run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // time since the last start, overall and per parity
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= 1'b0;
      age_q   <= '0;
      index_q <= '0;
    end else if (flush_i) begin
      live_q <= 1'b0;
    end else if (sched_assoc_i.start) begin
      live_q  <= 1'b1;
      age_q   <= AgeWidth'(1);
      index_q <= sched_assoc_i.index;
    end else if (age_q != AgeWidth'(AgeMax)) begin
      age_q <= age_q + 1'b1;
    end
  end

  for (genvar parity = 0; parity < 2; parity++) begin : g_parity
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        parity_seen_q[parity] <= 1'b0;
        parity_age_q[parity]  <= '0;
        hold_seen_q[parity]   <= 1'b0;
        hold_age_q[parity]    <= '0;
      end else begin
        if (sched_assoc_i.start && sched_assoc_i.index[0] == parity) begin
          parity_seen_q[parity] <= 1'b1;
          parity_age_q[parity]  <= AgeWidth'(1);
        end else if (parity_age_q[parity] != AgeWidth'(AgeMax)) begin
          parity_age_q[parity] <= parity_age_q[parity] + 1'b1;
        end
        if (hold_we[parity]) begin
          hold_seen_q[parity] <= 1'b1;
          hold_age_q[parity]  <= AgeWidth'(1);
        end else if (hold_age_q[parity] != AgeWidth'(AgeMax)) begin
          hold_age_q[parity] <= hold_age_q[parity] + 1'b1;
        end
      end
    end

    // stub slots stay put until every candidate has been read
    a_no_write_while_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
      stub_we[parity] |-> !hold_seen_q[parity] || hold_age_q[parity] > AgeWidth'(ReadHold));

    // the next event of this parity writes from start + LatAssoc at the earliest
    a_write_not_early :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
      stub_we[parity] |-> parity_seen_q[parity]
          && parity_age_q[parity] >= AgeWidth'(LatAssoc - 1));

    // bins and flags complete one cycle ahead of the track start
    a_hold_timing :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
      hold_we[parity] |-> parity_seen_q[parity] && parity_age_q[parity] == AgeWidth'(HoldWrite));

    // bins and flags held through the last candidate read and the merger's flag sample
    a_hold_lifetime :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
      hold_we[parity] |-> !hold_seen_q[parity] || hold_age_q[parity] >= AgeWidth'(HoldNeeded));
  end

  // store reads
  assign reading = sched_assoc_i.start || (live_q && age_q < AgeWidth'(SlotDepth));
  assign expected_addr = sched_assoc_i.start
      ? StubStoreAddrWidth'(sched_assoc_i.index) * StubStoreAddrWidth'(SlotDepth)
      : StubStoreAddrWidth'(index_q) * StubStoreAddrWidth'(SlotDepth) + StubStoreAddrWidth'(age_q);

  a_read_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q || flush_i) assoc_store_rd_en_o == reading);

  a_read_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
    assoc_store_rd_en_o |-> assoc_store_rd_addr_o == expected_addr);

  a_start_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
    sched_assoc_i.start |-> !(live_q && age_q < AgeWidth'(SlotDepth)));

  // registered read port
  assign expected_bin = cand_buf_q[line_sector_rd_parity_i][line_sector_rd_cand_i];

  a_read_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !run_q)
    1'b1 |=> sector_line_rd_data_o.bin == $past(
      expected_bin
  ));

endmodule

bind bht_associator bht_associator_chk #(.SlotDepth(SlotDepth)) u_chk (.*);
