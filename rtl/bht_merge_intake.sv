module bht_merge_intake
  import bht_pkg::*;
#(
    parameter int unsigned Pipes = bht_pkg::NumPipes,
    parameter int unsigned Sectors = bht_pkg::NumSectors,
    parameter int unsigned Candidates = bht_pkg::NumCands,
    parameter int unsigned OutLinks = bht_pkg::NumOutLinks,
    localparam int unsigned NumTracks = Sectors * Candidates,
    localparam int unsigned TallyWidth = $clog2(NumTracks + 1),
    localparam int unsigned RankStepWidth = $clog2(NumTracks / OutLinks),
    localparam int unsigned NumQuality = 2 ** QualityWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input sched_t                  sched_merge_i,
    input track_lane_t [Pipes-1:0] line_merge_track_i,

    output logic                                          intake_dup_clear_o,
    output logic                                          intake_dup_last_o,
    output logic                                          intake_dup_phi_o,
    output logic [$clog2(Candidates)-1:0]                 intake_dup_cand_o,
    output logic [             Pipes-1:0]                 intake_dup_take_o,
    input  logic                                          dup_intake_done_i,
    input  logic [         NumTracks-1:0]                 dup_intake_kept_i,
    input  logic [         NumTracks-1:0]                 dup_intake_owner_drop_i,
    input  logic [         NumTracks-1:0]                 dup_intake_dup_drop_i,
    output logic [        NumQuality-1:0][TallyWidth-1:0] intake_rank_base_o,
    output logic [        TallyWidth-1:0]                 intake_rank_total_o,

    input  logic                               rank_intake_live_i,
    input  logic          [ RankStepWidth-1:0] rank_intake_step_i,
    input  logic                               rank_intake_parity_i,
    output logic          [      OutLinks-1:0] intake_rank_valid_s1_o,
    output merge_body_t   [      OutLinks-1:0] intake_rank_body_s1_o,
    output vertex_track_t [      OutLinks-1:0] merge_vertex_track_o,
    output logic          [MergeDropWidth-1:0] merge_reg_owner_drop_o,
    output logic          [MergeDropWidth-1:0] merge_reg_dup_drop_o
);

  localparam int unsigned AddrWidth = $clog2(NumTracks);
  localparam int unsigned CandWidth = $clog2(Candidates);
  localparam int unsigned SectorsPerPipe = Sectors / Pipes;
  localparam int unsigned IntakeCycles = SectorsPerPipe * Candidates;
  localparam int unsigned IntakeWidth = $clog2(IntakeCycles);
  localparam int unsigned SectorSelWidth = $clog2(SectorsPerPipe);
  localparam int unsigned ReadLanes = OutLinks;
  localparam int unsigned SectorWidth = SectorIdWidth;

  // the valid bit travels separately
  // verilator lint_off UNUSEDSIGNAL
  function automatic merge_body_t body_of(track_t track);
    return
    '{
        qpt: track.qpt,
        phi0: track.phi0,
        tanl: track.tanl,
        z0: track.z0,
        mask: track.mask,
        quality: track.quality,
        count: track.count
    }
    ;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // intake sequencing, busy is read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic intake_busy_q;
  // verilator lint_on UNUSEDSIGNAL
  logic intake_parity_q;
  logic intake_live;
  logic [IntakeWidth-1:0] intake_step;
  logic intake_parity;

  bht_event_seq #(
      .Steps(IntakeCycles)
  ) u_intake_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .start_i          (sched_merge_i.start),
      .start_parity_i   (sched_merge_i.index[0]),
      .seq_busy_o       (intake_busy_q),
      .seq_live_o       (intake_live),
      .seq_step_o       (intake_step),
      .seq_parity_o     (intake_parity),
      .seq_held_parity_o(intake_parity_q)
  );

  // intake, one stage before the track buffer
  logic [Pipes-1:0] take_s1;
  logic [Pipes-1:0][AddrWidth-1:0] addr_s1;
  merge_body_t [Pipes-1:0] body_s1;
  logic parity_s1;

  logic [Pipes-1:0] lane_take;
  logic [Pipes-1:0][AddrWidth-1:0] lane_addr;
  logic intake_clear;
  logic intake_last;

  assign intake_clear = sched_merge_i.start & ~flush_i;
  assign intake_last  = intake_live & ~flush_i & (intake_step == IntakeWidth'(IntakeCycles - 1));

  for (genvar pipe = 0; pipe < Pipes; pipe++) begin : g_intake
    logic [SectorWidth-1:0] sector;
    logic [  CandWidth-1:0] cand;

    // a pipe alternates between its sectors, one candidate every two cycles
    assign sector = SectorWidth'(SectorsPerPipe * pipe) +
        SectorWidth'(intake_step[SectorSelWidth-1:0]);
    assign cand = intake_step[IntakeWidth-1:SectorSelWidth];
    assign lane_addr[pipe] = {sector, cand};
    assign lane_take[pipe] = intake_live & ~flush_i & line_merge_track_i[pipe].track.valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_s1 <= '0;
    end else begin
      take_s1 <= lane_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (intake_live) begin
      parity_s1 <= intake_parity;
      addr_s1   <= lane_addr;
      for (int pipe = 0; pipe < Pipes; pipe++) begin
        body_s1[pipe] <= body_of(line_merge_track_i[pipe].track);
      end
    end
  end

  // to the duplicate remover
  assign intake_dup_clear_o = intake_clear;
  assign intake_dup_last_o  = intake_last;
  assign intake_dup_phi_o   = intake_step[0];
  assign intake_dup_cand_o  = intake_step[IntakeWidth-1:SectorSelWidth];
  assign intake_dup_take_o  = lane_take;

  // track buffers by event parity, each body written only by its own pipe
  localparam int unsigned EntriesPerPipe = NumTracks / Pipes;

  merge_body_t [1:0][NumTracks-1:0] buffer_body_q;

  always_ff @(posedge clk_i) begin
    for (int parity = 0; parity < 2; parity++) begin
      for (int addr = 0; addr < NumTracks; addr++) begin
        if (take_s1[addr/EntriesPerPipe] && parity_s1 == parity[0] &&
            addr_s1[addr/EntriesPerPipe] == AddrWidth'(addr)) begin
          buffer_body_q[parity][addr] <= body_s1[addr/EntriesPerPipe];
        end
      end
    end
  end

  // outcome of every entry, all written at once when the remover is done
  logic [1:0][NumTracks-1:0] buffer_valid_q;
  logic [1:0][NumTracks-1:0] buffer_owner_drop_q;
  logic [1:0][NumTracks-1:0] buffer_dup_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q      <= '0;
      buffer_owner_drop_q <= '0;
      buffer_dup_drop_q   <= '0;
    end else if (dup_intake_done_i && !flush_i) begin
      buffer_valid_q[intake_parity_q]      <= dup_intake_kept_i;
      buffer_owner_drop_q[intake_parity_q] <= dup_intake_owner_drop_i;
      buffer_dup_drop_q[intake_parity_q]   <= dup_intake_dup_drop_i;
    end
  end

  // quality histogram as rank bases, a popcount per sector and then a sum over sectors
  // tally[level] counts the kept tracks of quality level or above
  localparam int unsigned PartWidth = $clog2(Candidates + 1);

  logic [NumQuality-1:0][Sectors-1:0][PartWidth-1:0] tally_part_d;
  logic [NumQuality-1:0][Sectors-1:0][PartWidth-1:0] tally_part_s1;
  logic [NumQuality-1:0][TallyWidth-1:0] tally;
  logic tally_live_s1;

  function automatic logic [PartWidth-1:0] popcount(logic [Candidates-1:0] bits);
    logic [PartWidth-1:0] sum;
    sum = '0;
    for (int index = 0; index < Candidates; index++) begin
      sum = sum + PartWidth'(bits[index]);
    end
    return sum;
  endfunction

  for (genvar sector = 0; sector < Sectors; sector++) begin : g_tally
    logic [Candidates-1:0][QualityWidth-1:0] quality;

    for (genvar cand = 0; cand < Candidates; cand++) begin : g_cand
      assign quality[cand] = buffer_body_q[intake_parity_q][Candidates*sector+cand].quality;
    end

    for (genvar level = 0; level < NumQuality; level++) begin : g_level
      logic [Candidates-1:0] counted;

      for (genvar cand = 0; cand < Candidates; cand++) begin : g_cand
        assign counted[cand] = dup_intake_kept_i[Candidates*sector+cand] &&
            int'(quality[cand]) >= level;
      end

      assign tally_part_d[level][sector] = popcount(counted);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_live_s1 <= 1'b0;
    end else begin
      tally_live_s1 <= dup_intake_done_i & ~flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dup_intake_done_i) begin
      tally_part_s1 <= tally_part_d;
    end
  end

  always_comb begin
    for (int level = 0; level < NumQuality; level++) begin
      tally[level] = '0;
      for (int sector = 0; sector < Sectors; sector++) begin
        tally[level] = tally[level] + TallyWidth'(tally_part_s1[level][sector]);
      end
    end
  end

  // base[q] counts the kept tracks of quality above q, so it is the first rank of quality q
  logic [NumQuality-1:0][TallyWidth-1:0] base_q;
  logic [TallyWidth-1:0] total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q  <= '0;
      total_q <= '0;
    end else if (tally_live_s1 && !flush_i) begin
      base_q  <= {TallyWidth'(0), tally[NumQuality-1:1]};
      total_q <= tally[0];
    end
  end

  assign intake_rank_base_o  = base_q;
  assign intake_rank_total_o = total_q;

  // buffer read, four entries per cycle in address order
  logic [ReadLanes-1:0] read_valid_s1;
  merge_body_t [ReadLanes-1:0] read_body_s1;

  logic [MergeDropWidth-1:0] owner_drop_s1;
  logic [MergeDropWidth-1:0] dup_drop_s1;
  logic [MergeDropWidth-1:0] owner_drop_read;
  logic [MergeDropWidth-1:0] dup_drop_read;

  always_comb begin
    owner_drop_read = '0;
    dup_drop_read   = '0;
    for (int lane = 0; lane < ReadLanes; lane++) begin
      owner_drop_read = owner_drop_read +
          MergeDropWidth'(buffer_owner_drop_q[rank_intake_parity_i][ReadLanes*rank_intake_step_i+lane]);
      dup_drop_read = dup_drop_read +
          MergeDropWidth'(buffer_dup_drop_q[rank_intake_parity_i][ReadLanes*rank_intake_step_i+lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_s1 <= '0;
      owner_drop_s1 <= '0;
      dup_drop_s1   <= '0;
    end else begin
      owner_drop_s1 <= rank_intake_live_i ? owner_drop_read : '0;
      dup_drop_s1   <= rank_intake_live_i ? dup_drop_read : '0;
      for (int lane = 0; lane < ReadLanes; lane++) begin
        read_valid_s1[lane] <= rank_intake_live_i &
            buffer_valid_q[rank_intake_parity_i][ReadLanes*rank_intake_step_i+lane];
      end
    end
  end

  // drops are counted as the ranking reads them, at most four per cycle
  assign merge_reg_owner_drop_o = owner_drop_s1;
  assign merge_reg_dup_drop_o   = dup_drop_s1;

  always_ff @(posedge clk_i) begin
    if (rank_intake_live_i) begin
      for (int lane = 0; lane < ReadLanes; lane++) begin
        read_body_s1[lane] <=
            buffer_body_q[rank_intake_parity_i][ReadLanes*rank_intake_step_i+lane];
      end
    end
  end

  assign intake_rank_valid_s1_o = read_valid_s1;
  assign intake_rank_body_s1_o  = read_body_s1;

  // kept tracks to the vertex histogrammer, in address order
  always_comb begin
    for (int lane = 0; lane < ReadLanes; lane++) begin
      merge_vertex_track_o[lane] = '{
          valid: read_valid_s1[lane],
          qpt: read_body_s1[lane].qpt,
          z0: read_body_s1[lane].z0
      };
    end
  end

endmodule
