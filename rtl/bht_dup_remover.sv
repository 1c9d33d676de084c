module bht_dup_remover
  import bht_pkg::*;
#(
    parameter int unsigned Pipes = bht_pkg::NumPipes,
    parameter int unsigned Candidates = bht_pkg::NumCands
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // only the boundaries and margins are used here
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t                                 sched_dup_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                 merge_dup_clear_i,
    input logic                                 merge_dup_last_i,
    input logic                                 merge_dup_phi_i,
    input logic        [$clog2(Candidates)-1:0] merge_dup_cand_i,
    input logic        [             Pipes-1:0] merge_dup_take_i,
    // only phi0, tanl, the layer mask, the quality and the stub ids are used
    // verilator lint_off UNUSEDSIGNAL
    input track_lane_t [             Pipes-1:0] line_dup_track_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic                                      dup_merge_done_o,
    output logic [NumPhiSectors*Pipes*Candidates-1:0] dup_merge_kept_o,
    output logic [NumPhiSectors*Pipes*Candidates-1:0] dup_merge_owner_drop_o,
    output logic [NumPhiSectors*Pipes*Candidates-1:0] dup_merge_dup_drop_o
);

  localparam int unsigned Sectors = NumPhiSectors * Pipes;
  localparam int unsigned NumTracks = Sectors * Candidates;
  localparam int unsigned EntriesPerPipe = NumPhiSectors * Candidates;
  localparam int unsigned CandWidth = $clog2(Candidates);
  localparam int unsigned AddrWidth = $clog2(NumTracks);
  localparam int unsigned PhiBoundWidth = TrackPhiWidth + 2;
  localparam int unsigned TanlBoundWidth = TanlWidth + 2;
  localparam int unsigned SharedWidth = $clog2(NumLayers + 1);

  // entry 16 s + k holds candidate k of sector s, and pipe q delivers eta sector q
  function automatic int unsigned sector_of(int unsigned entry);
    return entry / Candidates;
  endfunction

  function automatic int unsigned pipe_of(int unsigned entry);
    return entry / EntriesPerPipe;
  endfunction

  function automatic logic phi_of(int unsigned entry);
    return 1'(sector_of(entry) % NumPhiSectors);
  endfunction

  function automatic logic [CandWidth-1:0] cand_of(int unsigned entry);
    return CandWidth'(entry % Candidates);
  endfunction

  // only eta sectors at most one apart are compared
  function automatic logic eta_neighbour(int unsigned pipe, int unsigned entry);
    return (pipe_of(entry) + 1 >= pipe) && (pipe_of(entry) <= pipe + 1);
  endfunction

  function automatic logic [SharedWidth-1:0] layer_count(logic [NumLayers-1:0] mask);
    logic [SharedWidth-1:0] count;
    count = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      count = count + SharedWidth'(mask[layer]);
    end
    return count;
  endfunction

  // at least DupMinShared shared stubs and at least half the layers of the shorter track
  function automatic logic duplicate(logic [NumLayers-1:0] mask_a, stub_id_t [NumLayers-1:0] id_a,
                                     logic [SharedWidth-1:0] count_a, logic [NumLayers-1:0] mask_b,
                                     stub_id_t [NumLayers-1:0] id_b,
                                     logic [SharedWidth-1:0] count_b);
    logic [SharedWidth-1:0] shared;
    logic [SharedWidth-1:0] shorter;
    shared = '0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      if (mask_a[layer] && mask_b[layer] && id_a[layer] == id_b[layer]) begin
        shared = shared + 1'b1;
      end
    end
    shorter = (count_a < count_b) ? count_a : count_b;
    return int'(shared) >= DupMinShared && {shared, 1'b0} >= {1'b0, shorter};
  endfunction

  // X beats Y on the higher quality, then owned against not owned, then on the lower address
  function automatic logic beats(logic owned_x, logic [QualityWidth-1:0] quality_x,
                                 int unsigned entry_x, logic owned_y,
                                 logic [QualityWidth-1:0] quality_y, int unsigned entry_y);
    logic ahead;
    ahead = (owned_x && !owned_y) || (owned_x == owned_y && entry_x < entry_y);
    return (quality_x > quality_y) || (quality_x == quality_y && ahead);
  endfunction

  // pairs that are ever compared, eta sectors at most one apart and never an entry with itself
  function automatic logic [NumTracks-1:0][NumTracks-1:0] compared_pairs();
    logic [NumTracks-1:0][NumTracks-1:0] pairs;
    for (int unsigned loser = 0; loser < NumTracks; loser++) begin
      for (int unsigned winner = 0; winner < NumTracks; winner++) begin
        pairs[loser][winner] = eta_neighbour(pipe_of(loser), winner) && winner != loser;
      end
    end
    return pairs;
  endfunction

  localparam logic [NumTracks-1:0][NumTracks-1:0] ComparedPairs = compared_pairs();

  // ownership, guard band and layer count of each arrival
  logic [Pipes-1:0] lane_owned;
  logic [Pipes-1:0] lane_guard;
  logic [Pipes-1:0][SharedWidth-1:0] lane_count;

  logic signed [PhiBoundWidth-1:0] phi_boundary;
  logic signed [PhiBoundWidth-1:0] phi_margin;
  logic signed [TanlBoundWidth-1:0] eta_margin;

  assign phi_boundary = PhiBoundWidth'(sched_dup_cfg_i.phi_boundary);
  assign phi_margin   = PhiBoundWidth'(sched_dup_cfg_i.phi_margin);
  assign eta_margin   = TanlBoundWidth'(sched_dup_cfg_i.eta_margin);

  for (genvar pipe = 0; pipe < Pipes; pipe++) begin : g_region
    logic signed [PhiBoundWidth-1:0] phi0;
    logic signed [TanlBoundWidth-1:0] tanl;
    logic owned_phi;
    logic guard_phi;
    logic owned_lower;
    logic guard_lower;
    logic owned_upper;
    logic guard_upper;

    assign phi0 = PhiBoundWidth'(line_dup_track_i[pipe].track.phi0);
    assign tanl = TanlBoundWidth'(line_dup_track_i[pipe].track.tanl);

    assign owned_phi = merge_dup_phi_i ? phi0 >= phi_boundary : phi0 < phi_boundary;
    assign guard_phi = merge_dup_phi_i ? phi0 >= phi_boundary - phi_margin :
        phi0 < phi_boundary + phi_margin;

    if (pipe > 0) begin : g_lower
      logic signed [TanlBoundWidth-1:0] bound;
      assign bound = TanlBoundWidth'($signed(sched_dup_cfg_i.eta_boundary[pipe-1]));
      assign owned_lower = tanl >= bound;
      assign guard_lower = tanl >= bound - eta_margin;
    end else begin : g_no_lower
      assign owned_lower = 1'b1;
      assign guard_lower = 1'b1;
    end

    if (pipe < Pipes - 1) begin : g_upper
      logic signed [TanlBoundWidth-1:0] bound;
      assign bound = TanlBoundWidth'($signed(sched_dup_cfg_i.eta_boundary[pipe]));
      assign owned_upper = tanl < bound;
      assign guard_upper = tanl < bound + eta_margin;
    end else begin : g_no_upper
      assign owned_upper = 1'b1;
      assign guard_upper = 1'b1;
    end

    assign lane_owned[pipe] = owned_phi & owned_lower & owned_upper;
    assign lane_guard[pipe] = guard_phi & guard_lower & guard_upper;
    assign lane_count[pipe] = layer_count(line_dup_track_i[pipe].track.mask);
  end

  // intake bank, written as the tracks arrive
  logic [NumTracks-1:0] entry_write;
  logic [NumTracks-1:0] present_q;
  logic [NumTracks-1:0] owned_q;
  logic [NumTracks-1:0] guard_q;
  logic [NumTracks-1:0][QualityWidth-1:0] quality_q;
  logic [NumTracks-1:0][NumLayers-1:0] mask_q;
  logic [NumTracks-1:0][SharedWidth-1:0] count_q;
  stub_id_t [NumTracks-1:0][NumLayers-1:0] id_q;

  always_comb begin
    for (int entry = 0; entry < NumTracks; entry++) begin
      entry_write[entry] = merge_dup_take_i[pipe_of(entry)] && phi_of(entry) == merge_dup_phi_i &&
          cand_of(entry) == merge_dup_cand_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else begin
      for (int entry = 0; entry < NumTracks; entry++) begin
        if (entry_write[entry]) begin
          present_q[entry] <= 1'b1;
        end else if (merge_dup_clear_i) begin
          present_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < NumTracks; entry++) begin
      if (entry_write[entry]) begin
        owned_q[entry]   <= lane_owned[pipe_of(entry)];
        guard_q[entry]   <= lane_guard[pipe_of(entry)];
        quality_q[entry] <= line_dup_track_i[pipe_of(entry)].track.quality;
        mask_q[entry]    <= line_dup_track_i[pipe_of(entry)].track.mask;
        count_q[entry]   <= lane_count[pipe_of(entry)];
        id_q[entry]      <= line_dup_track_i[pipe_of(entry)].stub_id;
      end
    end
  end

  // at s1 the bank holds every earlier step and the other lanes of this step, so a pair that
  // arrives in one step is compared from both sides
  // the arrival's own entry is already written and is masked out by its address
  logic [Pipes-1:0] take_s1;
  logic last_s1;
  logic phi_s1;
  logic [CandWidth-1:0] cand_s1;
  logic [Pipes-1:0] owned_s1;
  logic [Pipes-1:0][QualityWidth-1:0] quality_s1;
  logic [Pipes-1:0][NumLayers-1:0] mask_s1;
  logic [Pipes-1:0][SharedWidth-1:0] count_s1;
  stub_id_t [Pipes-1:0][NumLayers-1:0] id_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_s1 <= '0;
      last_s1 <= 1'b0;
    end else begin
      take_s1 <= merge_dup_take_i;
      last_s1 <= merge_dup_last_i & ~flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_dup_take_i != '0) begin
      phi_s1  <= merge_dup_phi_i;
      cand_s1 <= merge_dup_cand_i;
    end
    for (int pipe = 0; pipe < Pipes; pipe++) begin
      if (merge_dup_take_i[pipe]) begin
        owned_s1[pipe]   <= lane_owned[pipe];
        quality_s1[pipe] <= line_dup_track_i[pipe].track.quality;
        mask_s1[pipe]    <= line_dup_track_i[pipe].track.mask;
        count_s1[pipe]   <= lane_count[pipe];
        id_s1[pipe]      <= line_dup_track_i[pipe].stub_id;
      end
    end
  end

  logic [Pipes-1:0][NumTracks-1:0] dup_d;

  always_comb begin
    for (int pipe = 0; pipe < Pipes; pipe++) begin
      for (int entry = 0; entry < NumTracks; entry++) begin
        dup_d[pipe][entry] = 1'b0;
        if (eta_neighbour(pipe, entry)) begin
          dup_d[pipe][entry] = take_s1[pipe] && present_q[entry] &&
              entry != Candidates * (NumPhiSectors * pipe + int'(phi_s1)) + int'(cand_s1) &&
              duplicate(mask_s1[pipe], id_s1[pipe], count_s1[pipe], mask_q[entry], id_q[entry],
                        count_q[entry]);
        end
      end
    end
  end

  // comparison result registered before the bit update
  logic [Pipes-1:0][NumTracks-1:0] dup_s2;
  logic [Pipes-1:0] take_s2;
  logic last_s2;
  logic phi_s2;
  logic [CandWidth-1:0] cand_s2;
  logic [Pipes-1:0] owned_s2;
  logic [Pipes-1:0][QualityWidth-1:0] quality_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dup_s2  <= '0;
      take_s2 <= '0;
      last_s2 <= 1'b0;
    end else begin
      dup_s2  <= dup_d;
      take_s2 <= take_s1;
      last_s2 <= last_s1 & ~flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_s1 != '0) begin
      phi_s2     <= phi_s1;
      cand_s2    <= cand_s1;
      owned_s2   <= owned_s1;
      quality_s2 <= quality_s1;
    end
  end

  // bit update, the earlier member of a pair from the matrix column and the arrival from its row
  logic [Pipes-1:0][NumTracks-1:0] arrival_wins;
  logic [Pipes-1:0] arrival_dup;
  logic [Pipes-1:0] arrival_beaten;
  logic [Pipes-1:0][NumTracks-1:0] arrival_loses_to;
  logic [Pipes-1:0][AddrWidth-1:0] arrival_entry;
  logic [NumTracks-1:0] arrival_here;
  logic [NumTracks-1:0] has_dup_set;
  logic [NumTracks-1:0] beaten_set;
  logic [NumTracks-1:0][NumTracks-1:0] beaten_by_set;
  logic [NumTracks-1:0] has_dup_q;
  logic [NumTracks-1:0] beaten_q;
  logic [NumTracks-1:0][NumTracks-1:0] beaten_by_q;

  always_comb begin
    for (int pipe = 0; pipe < Pipes; pipe++) begin
      arrival_entry[pipe] = AddrWidth'(Candidates * (NumPhiSectors * pipe + int'(phi_s2)) +
                                       int'(cand_s2));
      arrival_dup[pipe] = 1'b0;
      arrival_beaten[pipe] = 1'b0;
      for (int entry = 0; entry < NumTracks; entry++) begin
        arrival_wins[pipe][entry] = beats(
          owned_s2[pipe],
          quality_s2[pipe],
          int'(arrival_entry[pipe]),
          owned_q[entry],
          quality_q[entry],
          entry
        );
        arrival_loses_to[pipe][entry] = dup_s2[pipe][entry] & ~arrival_wins[pipe][entry];
        arrival_dup[pipe] = arrival_dup[pipe] | dup_s2[pipe][entry];
        arrival_beaten[pipe] = arrival_beaten[pipe] | arrival_loses_to[pipe][entry];
      end
    end

    for (int entry = 0; entry < NumTracks; entry++) begin
      arrival_here[entry] = take_s2[pipe_of(entry)] && phi_of(entry) == phi_s2 &&
          cand_of(entry) == cand_s2;
      has_dup_set[entry] = 1'b0;
      beaten_set[entry] = 1'b0;
      beaten_by_set[entry] = '0;
      for (int pipe = 0; pipe < Pipes; pipe++) begin
        has_dup_set[entry] = has_dup_set[entry] | dup_s2[pipe][entry];
        beaten_set[entry]  = beaten_set[entry] | (dup_s2[pipe][entry] & arrival_wins[pipe][entry]);
        if (take_s2[pipe]) begin
          beaten_by_set[entry][arrival_entry[pipe]] = dup_s2[pipe][entry] &
              arrival_wins[pipe][entry];
        end
      end
      if (arrival_here[entry]) begin
        has_dup_set[entry] = has_dup_set[entry] | arrival_dup[pipe_of(entry)];
        beaten_set[entry] = beaten_set[entry] | arrival_beaten[pipe_of(entry)];
        beaten_by_set[entry] = beaten_by_set[entry] | arrival_loses_to[pipe_of(entry)];
      end
    end
  end

  // next state of the duplicate bits
  // beaten_by[y][x] is set when x is a duplicate of y and beats it, and the mask leaves no
  // flop where x and y are never compared
  logic [NumTracks-1:0] has_dup_next;
  logic [NumTracks-1:0] beaten_next;
  logic [NumTracks-1:0][NumTracks-1:0] beaten_by_next;

  always_comb begin
    has_dup_next = merge_dup_clear_i ? '0 : has_dup_q | has_dup_set;
    beaten_next  = merge_dup_clear_i ? '0 : beaten_q | beaten_set;
    for (int entry = 0; entry < NumTracks; entry++) begin
      beaten_by_next[entry] = merge_dup_clear_i ? '0 :
          (beaten_by_q[entry] | beaten_by_set[entry]) & ComparedPairs[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      has_dup_q <= '0;
      beaten_q  <= '0;
    end else begin
      has_dup_q <= has_dup_next;
      beaten_q  <= beaten_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < NumTracks; entry++) begin
        beaten_by_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < NumTracks; entry++) begin
        beaten_by_q[entry] <= beaten_by_next[entry];
      end
    end
  end

  // decision, registered in the update cycle of the last step
  // The outcome is formed from the next state of the bank, so that it leaves flops in the
  // decision cycle with the value that the bank itself gives there.
  // a track that no duplicate beats is dominant, and only a dominant winner drops its duplicate
  logic [NumTracks-1:0] present_next;
  logic [NumTracks-1:0] guard_next;
  logic [NumTracks-1:0] dominated;
  logic done_q;
  logic [NumTracks-1:0] kept_q;
  logic [NumTracks-1:0] owner_drop_q;
  logic [NumTracks-1:0] dup_drop_q;

  always_comb begin
    for (int entry = 0; entry < NumTracks; entry++) begin
      present_next[entry] = entry_write[entry] | (present_q[entry] & ~merge_dup_clear_i);
      guard_next[entry] = entry_write[entry] ? lane_guard[pipe_of(entry)] : guard_q[entry];
      dominated[entry] = |(beaten_by_next[entry] & ~beaten_next);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= last_s2 & ~flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_s2 && !flush_i) begin
      kept_q       <= present_next & ((has_dup_next & ~dominated) | (~has_dup_next & guard_next));
      owner_drop_q <= present_next & ~has_dup_next & ~guard_next;
      dup_drop_q   <= present_next & has_dup_next & dominated;
    end
  end

  assign dup_merge_done_o       = done_q;
  assign dup_merge_kept_o       = kept_q;
  assign dup_merge_owner_drop_o = owner_drop_q;
  assign dup_merge_dup_drop_o   = dup_drop_q;

endmodule
