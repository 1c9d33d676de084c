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
  localparam int unsigned MergedWidth = $clog2(Lanes * ((1 << WeightBits) - 1) + 1);
  localparam int unsigned BinMax = 65535;
  localparam int unsigned BinValueWidth = $clog2(BinMax + 1);
  localparam int unsigned WindowSumWidth = BinValueWidth + 2;
  localparam int unsigned StepSnap = FillCycles + 2;
  localparam int unsigned StepWidth = $clog2(StepSnap + 1);
  localparam int unsigned SearchStages = 4;
  localparam int unsigned Chunks = 2;
  localparam int unsigned ChunkBins = Bins / Chunks;
  localparam int unsigned ChunkQuads = ChunkBins / 4;
  localparam int unsigned TreeLevels = $clog2(ChunkQuads);
  localparam int unsigned TreeStages = 3;

  localparam int unsigned ResultBinBits = $bits(vertex_egress_result_o[0].bin);
  localparam int unsigned ScaleBits = ResultBinBits - BinBits;

  if (BinBits > ResultBinBits || BinBits < 3 || (1 << BinBits) != Bins) begin : g_bins_check
    $error("bht_vertex: the bin count must be a power of two from 8 up to the result bin field");
  end

  if (Z0Width < BinBits) begin : g_z0_check
    $error("bht_vertex: z0 is narrower than the bin index");
  end

  typedef struct packed {
    logic [WindowSumWidth-1:0] sum;
    logic [BinBits-1:0] bin;
  } best_t;

  // bin (z0 + 1024) >> (11 - BinBits), where adding half the range flips the sign bit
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

  // A histogram of fewer bins reports the full-size bin at the centre of its peak
  // bin, so that the header field and the primary window in egress keep their scale.
  function automatic logic [ResultBinBits-1:0] result_bin_of(logic [BinBits-1:0] bin);
    return (ResultBinBits'(bin) << ScaleBits) | ResultBinBits'((1 << ScaleBits) / 2);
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
    count = ChunkQuads;
    for (int unsigned earlier = 0; earlier < stage; earlier++) begin
      count = count >> tree_levels(earlier);
    end
    return count;
  endfunction

  // fill and snapshot sequencing, the step counts cycles after the start pulse
  logic start;
  logic fill_busy;
  logic [StepWidth-1:0] fill_step;
  logic fill_parity;
  logic fill_found_q;
  logic fill_accept;
  logic snap;
  logic [Lanes-1:0] lane_valid;

  assign start = sched_rank_i.start & ~flush_i;

  // the live flag and the start-cycle parity are not needed, because the fill
  // begins one cycle after the start pulse
  // verilator lint_off PINCONNECTEMPTY
  bht_event_seq #(
      .Steps(StepSnap + 1)
  ) u_fill_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .start_i          (start),
      .start_parity_i   (sched_rank_i.index[0]),
      .seq_busy_o       (fill_busy),
      .seq_live_o       (),
      .seq_step_o       (fill_step),
      .seq_parity_o     (),
      .seq_held_parity_o(fill_parity)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign fill_accept = fill_busy && fill_step <= StepWidth'(FillCycles) && !flush_i;
  assign snap = fill_busy && fill_step == StepWidth'(StepSnap) && !flush_i;

  logic [Lanes-1:0][WeightIndexBits-1:0] lane_weight_index;
  logic [Lanes-1:0][BinBits-1:0] lane_bin;
  logic [Lanes-1:0][WeightBits-1:0] lane_weight;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_valid[lane] = fill_accept && merge_vertex_track_i[lane].valid;
      lane_weight_index[lane] = weight_index_of(merge_vertex_track_i[lane].qpt);
      lane_bin[lane] = bin_of(merge_vertex_track_i[lane].z0);
      lane_weight[lane] = sched_rank_cfg_i.vertex_weight[lane_weight_index[lane]];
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

  // fill stage 1: bin and weight of each track, with the tracks of one bin merged
  // into the lowest lane, so that every bin takes at most one lane per cycle
  logic [Lanes-1:0] lane_first;
  logic [Lanes-1:0][MergedWidth-1:0] lane_merged;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_first[lane]  = lane_valid[lane];
      lane_merged[lane] = MergedWidth'(lane_weight[lane]);
      for (int other = 0; other < Lanes; other++) begin
        if (other != lane && lane_valid[other] && lane_bin[other] == lane_bin[lane]) begin
          if (other < lane) lane_first[lane] = 1'b0;
          lane_merged[lane] = lane_merged[lane] + MergedWidth'(lane_weight[other]);
        end
      end
    end
  end

  logic [Lanes-1:0] fill_valid_s1;
  logic [Lanes-1:0][BinBits-1:0] fill_bin_s1;
  logic [Lanes-1:0][MergedWidth-1:0] fill_weight_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_s1 <= '0;
    end else begin
      fill_valid_s1 <= lane_first;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_accept) begin
      fill_bin_s1 <= lane_bin;
      fill_weight_s1 <= lane_merged;
    end
  end

  // fill stage 2: saturating add of the one lane that hits each bin
  logic [Bins-1:0][BinValueWidth-1:0] hist_q;

  for (genvar bin = 0; bin < Bins; bin++) begin : g_bin
    logic [Lanes-1:0] hit;
    logic [MergedWidth-1:0] weight;
    logic [BinValueWidth:0] total;

    always_comb begin
      weight = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        hit[lane] = fill_valid_s1[lane] && fill_bin_s1[lane] == BinBits'(bin);
        weight |= hit[lane] ? fill_weight_s1[lane] : '0;
      end
    end

    assign total = (BinValueWidth + 1)'(hist_q[bin]) + (BinValueWidth + 1)'(weight);

    // cleared at every start pulse, two cycles before the first write of the event
    always_ff @(posedge clk_i) begin
      if (sched_rank_i.start) begin
        hist_q[bin] <= '0;
      end else if (|hit) begin
        hist_q[bin] <= total[BinValueWidth] ? BinValueWidth'(BinMax) : total[BinValueWidth-1:0];
      end
    end
  end

  // search control, stage k holds the event from k cycles after the snapshot
  logic [SearchStages:1] search_valid_q;
  logic search_parity_q;
  logic search_found_q;
  logic [VertexWindowWidth-1:0] search_window_q;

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
      search_parity_q <= fill_parity;
      search_found_q  <= fill_found_q;
      search_window_q <= sched_rank_cfg_i.vertex_window;
    end
  end

  // The lower half of the windows is searched from the snapshot cycle and the
  // upper half one cycle later, both from the histogram itself. The next start
  // pulse clears it at the end of cycle FillCycles + 4 at the earliest.
  logic chunk;
  logic [Bins+1:0][BinValueWidth-1:0] hist_padded;
  logic [ChunkBins+1:0][BinValueWidth-1:0] chunk_hist;
  logic [ChunkBins-1:0][WindowSumWidth-1:0] window_d;
  best_t [ChunkBins/2-1:0] pair_d;
  best_t [ChunkQuads-1:0] best_d2;
  best_t [ChunkQuads-1:0] best_s2;

  assign chunk = search_valid_q[1];
  assign hist_padded = {BinValueWidth'(0), hist_q, BinValueWidth'(0)};
  assign chunk_hist = chunk ? hist_padded[Bins+1:ChunkBins] : hist_padded[ChunkBins+1:0];

  // search stage 1: window sums, bins outside the range count as zero, and the
  // first two compare levels
  always_comb begin
    for (int window = 0; window < ChunkBins; window++) begin
      window_d[window] = WindowSumWidth'(chunk_hist[window]) +
          WindowSumWidth'(chunk_hist[window+1]) + WindowSumWidth'(chunk_hist[window+2]);
    end
  end

  // The window sums of bins 2k + 1 and 2k differ by h[2k + 2] - h[2k - 1], so the
  // first level compares those two bins beside the adders instead of after them.
  always_comb begin
    for (int pair = 0; pair < ChunkBins / 2; pair++) begin
      if (chunk_hist[2*pair+3] > chunk_hist[2*pair]) begin
        pair_d[pair] = '{sum: window_d[2*pair+1], bin: {chunk, (BinBits - 1)'(2 * pair + 1)}};
      end else begin
        pair_d[pair] = '{sum: window_d[2*pair], bin: {chunk, (BinBits - 1)'(2 * pair)}};
      end
    end
    for (int quad = 0; quad < ChunkQuads; quad++) begin
      best_d2[quad] = pick(pair_d[2*quad], pair_d[2*quad+1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (snap || search_valid_q[1]) begin
      best_s2 <= best_d2;
    end
  end

  // search stages 2 to 4: argmax tree, then the upper half against the lower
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
        if (search_valid_q[stage] || search_valid_q[stage+1]) begin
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

  // the winning sum is not needed past the last compare
  // verilator lint_off UNUSEDSIGNAL
  best_t lower_q;
  best_t best_d5;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i) begin
    if (search_valid_q[SearchStages-1]) begin
      lower_q <= g_tree[TreeStages-1].tree_out[0];
    end
  end

  assign best_d5 = pick(lower_q, g_tree[TreeStages-1].tree_out[0]);

  // results by event parity, each held until the same parity is searched again
  vertex_result_t [1:0] result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (search_valid_q[SearchStages] && !flush_i) begin
      result_q[search_parity_q] <= '{
          found: search_found_q,
          bin: search_found_q ? result_bin_of(best_d5.bin) : '0,
          window: search_window_q
      };
    end
  end

  assign vertex_egress_result_o = result_q;

endmodule
