module bht_vertex
  import bht_pkg::*;
#(
    parameter int unsigned Lanes = bht_pkg::NumOutLinks,
    parameter int unsigned Bins = bht_pkg::NumVertexBins,
    parameter int unsigned FillCycles = bht_pkg::MaxTracks / bht_pkg::NumOutLinks
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input sched_t sched_rank_i,
    // only the vertex fields are used here
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t   sched_rank_cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input  vertex_track_t  [Lanes-1:0] merge_vertex_track_i,
    output vertex_result_t [      1:0] vertex_egress_result_o
);

  localparam int unsigned BinBits = $clog2(Bins);
  localparam int unsigned WeightBits = 8;
  localparam int unsigned WeightIndexBits = $clog2(NumWeights);
  localparam int unsigned WeightShift = 3;
  localparam int unsigned ScaledBits = QptWidth - WeightShift;
  localparam int unsigned WindowBits = 8;
  localparam int unsigned LaneMax = FillCycles * ((1 << WeightBits) - 1);
  localparam int unsigned LaneWidth = $clog2(LaneMax + 1);
  localparam int unsigned SumWidth = LaneWidth + $clog2(Lanes);
  localparam int unsigned BinMax = 65535;
  localparam int unsigned BinValueWidth = $clog2(BinMax + 1);
  localparam int unsigned WindowSumWidth = BinValueWidth + 2;
  localparam int unsigned StepSnap = FillCycles + 2;
  localparam int unsigned StepWidth = $clog2(StepSnap + 1);
  localparam int unsigned SearchStages = 4;
  localparam int unsigned PairCount = Bins / 2;
  localparam int unsigned QuadCount = Bins / 4;
  localparam int unsigned TreeLevels = BinBits - 2;
  localparam int unsigned TreeStages = 3;

  localparam int unsigned ResultBinBits = $bits(vertex_egress_result_o[0].bin);

  if (BinBits != ResultBinBits || (1 << BinBits) != Bins) begin : g_bins_check
    $error("bht_vertex: the bin count must be a power of two that fills the result bin field");
  end

  if (Z0Width < BinBits) begin : g_z0_check
    $error("bht_vertex: z0 is narrower than the bin index");
  end

  typedef struct packed {
    logic [WindowSumWidth-1:0] sum;
    logic [BinBits-1:0] bin;
  } best_t;

  // bin (z0 + 1024) >> 3, where adding half the range flips the sign bit
  // the low bits of z0 only select within a bin
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BinBits-1:0] bin_of(logic signed [Z0Width-1:0] z0);
    return {~z0[Z0Width-1], z0[Z0Width-2-:BinBits-1]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // min(31, |qpt| >> 3), the magnitude of the most negative qpt fits unsigned
  function automatic logic [WeightIndexBits-1:0] weight_index_of(logic signed [QptWidth-1:0] qpt);
    logic [  QptWidth-1:0] magnitude;
    logic [ScaledBits-1:0] scaled;
    magnitude = qpt[QptWidth-1] ? QptWidth'(-qpt) : qpt;
    scaled = ScaledBits'(magnitude >> WeightShift);
    return (32'(scaled) > NumWeights - 1) ? WeightIndexBits'(NumWeights - 1) :
        WeightIndexBits'(scaled);
  endfunction

  // the upper entry wins only when strictly greater, so a tie goes to the lower bin
  function automatic best_t pick(best_t lower, best_t upper);
    return (upper.sum > lower.sum) ? upper : lower;
  endfunction

  // compare levels of each tree stage, the earlier stages take the odd ones
  function automatic int unsigned tree_levels(int unsigned stage);
    return (TreeLevels + TreeStages - 1 - stage) / TreeStages;
  endfunction

  function automatic int unsigned tree_inputs(int unsigned stage);
    int unsigned count;
    count = QuadCount;
    for (int unsigned earlier = 0; earlier < stage; earlier++) begin
      count = count >> tree_levels(earlier);
    end
    return count;
  endfunction

  // fill and snapshot sequencing, step counts cycles after the start pulse
  logic start;
  logic fill_busy_q;
  logic [StepWidth-1:0] fill_step_q;
  logic fill_parity_q;
  logic fill_found_q;
  logic fill_accept;
  logic snap;
  logic [Lanes-1:0] lane_valid;

  assign start = sched_rank_i.start & ~flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_busy_q   <= 1'b0;
      fill_step_q   <= '0;
      fill_parity_q <= 1'b0;
    end else if (flush_i) begin
      fill_busy_q <= 1'b0;
    end else if (start) begin
      fill_busy_q   <= 1'b1;
      fill_step_q   <= StepWidth'(1);
      fill_parity_q <= sched_rank_i.index[0];
    end else if (fill_busy_q) begin
      fill_busy_q <= fill_step_q != StepWidth'(StepSnap);
      fill_step_q <= fill_step_q + 1'b1;
    end
  end

  assign fill_accept = fill_busy_q && fill_step_q <= StepWidth'(FillCycles) && !flush_i;
  assign snap = fill_busy_q && fill_step_q == StepWidth'(StepSnap) && !flush_i;

  logic [Lanes-1:0][WeightIndexBits-1:0] lane_weight_index;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_valid[lane] = fill_accept && merge_vertex_track_i[lane].valid;
      lane_weight_index[lane] = weight_index_of(merge_vertex_track_i[lane].qpt);
    end
  end

  // tagged when the event keeps a track, whatever its weight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_found_q <= 1'b0;
    end else if (start) begin
      fill_found_q <= 1'b0;
    end else if (|lane_valid) begin
      fill_found_q <= 1'b1;
    end
  end

  // fill stage 1: bin and weight of each track
  logic [Lanes-1:0] fill_valid_s1;
  logic [Lanes-1:0][BinBits-1:0] fill_bin_s1;
  logic [Lanes-1:0][WeightBits-1:0] fill_weight_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_s1 <= '0;
    end else begin
      fill_valid_s1 <= lane_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_accept) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        fill_bin_s1[lane] <= bin_of(merge_vertex_track_i[lane].z0);
        fill_weight_s1[lane] <= sched_rank_cfg_i.vertex_weight[lane_weight_index[lane]];
      end
    end
  end

  // fill stage 2: read-modify-write, one bank per lane so that tracks of one cycle never meet
  // a lane takes at most FillCycles weights per event, so its bins cannot wrap
  logic [Lanes-1:0][Bins-1:0][LaneWidth-1:0] bank_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic [LaneWidth-1:0] bank_read;
    logic [LaneWidth-1:0] bank_sum;

    assign bank_read = bank_q[lane][fill_bin_s1[lane]];
    assign bank_sum  = bank_read + LaneWidth'(fill_weight_s1[lane]);

    // cleared at every start pulse, two cycles before the first write of the event
    always_ff @(posedge clk_i) begin
      for (int bin = 0; bin < Bins; bin++) begin
        if (sched_rank_i.start) begin
          bank_q[lane][bin] <= '0;
        end else if (fill_valid_s1[lane] && fill_bin_s1[lane] == BinBits'(bin)) begin
          bank_q[lane][bin] <= bank_sum;
        end
      end
    end
  end

  // search control, stage k holds the event from k cycles after the snapshot
  logic [SearchStages:1] search_valid_q;
  logic [SearchStages:1] search_parity_q;
  logic [SearchStages:1] search_found_q;
  logic [SearchStages:1][WindowBits-1:0] search_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_valid_q <= '0;
    end else if (flush_i) begin
      search_valid_q <= '0;
    end else begin
      search_valid_q <= {search_valid_q[SearchStages-1:1], snap};
    end
  end

  always_ff @(posedge clk_i) begin
    if (snap) begin
      search_parity_q[1] <= fill_parity_q;
      search_found_q[1]  <= fill_found_q;
      search_window_q[1] <= sched_rank_cfg_i.vertex_window;
    end
    for (int stage = 2; stage <= SearchStages; stage++) begin
      if (search_valid_q[stage-1]) begin
        search_parity_q[stage] <= search_parity_q[stage-1];
        search_found_q[stage]  <= search_found_q[stage-1];
        search_window_q[stage] <= search_window_q[stage-1];
      end
    end
  end

  // search stage 1: lane sum, saturated at 65535
  logic [Bins-1:0][BinValueWidth-1:0] hist_d;
  logic [Bins-1:0][BinValueWidth-1:0] hist_s1;

  always_comb begin
    logic [SumWidth-1:0] total;
    for (int bin = 0; bin < Bins; bin++) begin
      total = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        total = total + SumWidth'(bank_q[lane][bin]);
      end
      hist_d[bin] = (32'(total) > BinMax) ? BinValueWidth'(BinMax) : BinValueWidth'(total);
    end
  end

  always_ff @(posedge clk_i) begin
    if (snap) begin
      hist_s1 <= hist_d;
    end
  end

  // search stage 2: window sums, bins outside the range count as zero, and the
  // first two compare levels
  logic [Bins+1:0][BinValueWidth-1:0] hist_padded;
  logic [Bins-1:0][WindowSumWidth-1:0] window_d;
  best_t [PairCount-1:0] pair_d;
  best_t [QuadCount-1:0] best_d2;
  best_t [QuadCount-1:0] best_s2;

  assign hist_padded = {BinValueWidth'(0), hist_s1, BinValueWidth'(0)};

  always_comb begin
    for (int bin = 0; bin < Bins; bin++) begin
      window_d[bin] = WindowSumWidth'(hist_padded[bin]) + WindowSumWidth'(hist_padded[bin+1]) +
          WindowSumWidth'(hist_padded[bin+2]);
    end
  end

  // The window sums of bins 2k + 1 and 2k differ by h[2k + 2] - h[2k - 1], so the
  // first level compares those two bins beside the adders instead of after them.
  always_comb begin
    for (int pair = 0; pair < PairCount; pair++) begin
      if (hist_padded[2*pair+3] > hist_padded[2*pair]) begin
        pair_d[pair] = '{sum: window_d[2*pair+1], bin: BinBits'(2 * pair + 1)};
      end else begin
        pair_d[pair] = '{sum: window_d[2*pair], bin: BinBits'(2 * pair)};
      end
    end
    for (int quad = 0; quad < QuadCount; quad++) begin
      best_d2[quad] = pick(pair_d[2*quad], pair_d[2*quad+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (search_valid_q[1]) begin
      best_s2 <= best_d2;
    end
  end

  // search stages 3 to 5: argmax tree, two compare levels per stage
  for (genvar stage = 0; stage < TreeStages; stage++) begin : g_tree
    localparam int unsigned Inputs = tree_inputs(stage);
    localparam int unsigned Levels = tree_levels(stage);
    localparam int unsigned Outputs = Inputs >> Levels;

    best_t [ Inputs-1:0] tree_in;
    best_t [Outputs-1:0] tree_out;

    if (stage == 0) begin : g_first
      assign tree_in = best_s2;
    end else begin : g_next
      best_t [Inputs-1:0] tree_q;

      always_ff @(posedge clk_i) begin
        if (search_valid_q[stage+1]) begin
          tree_q <= g_tree[stage-1].tree_out;
        end
      end

      assign tree_in = tree_q;
    end

    always_comb begin
      best_t [Inputs-1:0] level;
      level = tree_in;
      for (int step = 1; step <= Levels; step++) begin
        for (int entry = 0; entry < (Inputs >> step); entry++) begin
          level[entry] = pick(level[2*entry], level[2*entry+1]);
        end
      end
      tree_out = level[Outputs-1:0];
    end
  end

  // the winning sum is not needed past the tree
  // verilator lint_off UNUSEDSIGNAL
  best_t best_d5;
  // verilator lint_on UNUSEDSIGNAL

  assign best_d5 = g_tree[TreeStages-1].tree_out[0];

  // results by event parity, each held until the same parity is searched again
  vertex_result_t [1:0] result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (search_valid_q[SearchStages] && !flush_i) begin
      result_q[search_parity_q[SearchStages]] <= '{
          found: search_found_q[SearchStages],
          bin: search_found_q[SearchStages] ? best_d5.bin : '0,
          window: search_window_q[SearchStages]
      };
    end
  end

  assign vertex_egress_result_o = result_q;

endmodule
