module bht_merger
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

    input sched_t sched_merge_i,
    input cfg_t   sched_merge_cfg_i,
    input sched_t sched_rank_i,

    input track_lane_t   [  Pipes-1:0]      line_merge_track_i,
    input sector_flags_t [Sectors-1:0][1:0] sector_merge_flags_i,

    input  logic                                                     egress_merge_rd_parity_i,
    input  logic           [$clog2(Sectors*Candidates/OutLinks)-1:0] egress_merge_rd_slot_i,
    output track_lane_t    [                           OutLinks-1:0] merge_egress_track_o,
    output merge_summary_t [                                    1:0] merge_egress_summary_o,
    output vertex_track_t  [                           OutLinks-1:0] merge_vertex_track_o,
    output logic           [                                    2:0] merge_reg_owner_drop_o,
    output logic           [                                    2:0] merge_reg_dup_drop_o
);

  localparam int unsigned NumTracks = Sectors * Candidates;
  localparam int unsigned AddrWidth = $clog2(NumTracks);
  localparam int unsigned CandWidth = $clog2(Candidates);
  localparam int unsigned SectorsPerPipe = Sectors / Pipes;
  localparam int unsigned IntakeCycles = SectorsPerPipe * Candidates;
  localparam int unsigned IntakeWidth = $clog2(IntakeCycles);
  localparam int unsigned SectorSelWidth = $clog2(SectorsPerPipe);
  localparam int unsigned ReadLanes = OutLinks;
  localparam int unsigned RankCycles = NumTracks / ReadLanes;
  localparam int unsigned RankStepWidth = $clog2(RankCycles);
  localparam int unsigned Slots = NumTracks / OutLinks;
  localparam int unsigned LinkWidth = $clog2(OutLinks);
  localparam int unsigned TallyWidth = $clog2(NumTracks + 1);
  localparam int unsigned NumQuality = 2 ** QualityWidth;
  localparam int unsigned SectorWidth = 3;
  localparam int unsigned LinkTracksWidth = 6;

  typedef struct packed {
    logic signed [QptWidth-1:0] qpt;
    logic signed [TrackPhiWidth-1:0] phi0;
    logic signed [TanlWidth-1:0] tanl;
    logic signed [Z0Width-1:0] z0;
    logic [NumLayers-1:0] mask;
    logic [QualityWidth-1:0] quality;
    logic [bht_pkg::CountWidth-1:0] count;
  } body_t;

  typedef struct packed {
    body_t body;
    logic [SectorWidth-1:0] sector;
    logic [CandIndexWidth-1:0] cand;
  } ranked_t;

  // the valid bit travels separately
  // verilator lint_off UNUSEDSIGNAL
  function automatic body_t body_of(track_t track);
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
  body_t [Pipes-1:0] body_s1;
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

  // ownership and duplicates, decided three cycles after the last intake step
  logic dup_merge_done;
  logic [NumTracks-1:0] dup_merge_kept;
  logic [NumTracks-1:0] dup_merge_owner_drop;
  logic [NumTracks-1:0] dup_merge_dup_drop;

  bht_dup_remover #(
      .Pipes     (Pipes),
      .Candidates(Candidates)
  ) u_dup_remover (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .flush_i               (flush_i),
      .sched_dup_cfg_i       (sched_merge_cfg_i),
      .merge_dup_clear_i     (intake_clear),
      .merge_dup_last_i      (intake_last),
      .merge_dup_phi_i       (intake_step[0]),
      .merge_dup_cand_i      (intake_step[IntakeWidth-1:SectorSelWidth]),
      .merge_dup_take_i      (lane_take),
      .line_dup_track_i      (line_merge_track_i),
      .dup_merge_done_o      (dup_merge_done),
      .dup_merge_kept_o      (dup_merge_kept),
      .dup_merge_owner_drop_o(dup_merge_owner_drop),
      .dup_merge_dup_drop_o  (dup_merge_dup_drop)
  );

  // track buffers by event parity, each body written only by its own pipe
  localparam int unsigned EntriesPerPipe = NumTracks / Pipes;

  body_t [1:0][NumTracks-1:0] buffer_body_q;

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
    end else if (dup_merge_done) begin
      buffer_valid_q[intake_parity_q]      <= dup_merge_kept;
      buffer_owner_drop_q[intake_parity_q] <= dup_merge_owner_drop;
      buffer_dup_drop_q[intake_parity_q]   <= dup_merge_dup_drop;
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
        assign counted[cand] = dup_merge_kept[Candidates*sector+cand] &&
            int'(quality[cand]) >= level;
      end

      assign tally_part_d[level][sector] = popcount(counted);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_live_s1 <= 1'b0;
    end else begin
      tally_live_s1 <= dup_merge_done & ~flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dup_merge_done) begin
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
  sector_flags_t [Sectors-1:0] intake_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q  <= '0;
      total_q <= '0;
    end else if (tally_live_s1) begin
      base_q  <= {TallyWidth'(0), tally[NumQuality-1:1]};
      total_q <= tally[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_flags_q <= '0;
    end else if (intake_clear) begin
      for (int sector = 0; sector < Sectors; sector++) begin
        intake_flags_q[sector] <= sector_merge_flags_i[sector][sched_merge_i.index[0]];
      end
    end
  end

  // ranking sequencing, busy is read only by the bound checker
  logic rank_start;
  // verilator lint_off UNUSEDSIGNAL
  logic rank_busy_q;
  // verilator lint_on UNUSEDSIGNAL
  logic rank_live;
  logic [RankStepWidth-1:0] rank_step;
  logic rank_parity;

  assign rank_start = sched_rank_i.start & ~flush_i;

  // the held parity is not needed, because ranking ends with its last step
  // verilator lint_off PINCONNECTEMPTY
  bht_event_seq #(
      .Steps(RankCycles)
  ) u_rank_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .start_i          (rank_start),
      .start_parity_i   (sched_rank_i.index[0]),
      .seq_busy_o       (rank_busy_q),
      .seq_live_o       (rank_live),
      .seq_step_o       (rank_step),
      .seq_parity_o     (rank_parity),
      .seq_held_parity_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  // summary for egress
  merge_summary_t [1:0] summary_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q <= '0;
    end else if (rank_start) begin
      summary_q[rank_parity].event_tracks <= 8'(total_q);
      for (int link = 0; link < OutLinks; link++) begin
        summary_q[rank_parity].link_tracks[link] <=
            LinkTracksWidth'((total_q + TallyWidth'(OutLinks - 1 - link)) >> LinkWidth);
      end
      for (int sector = 0; sector < Sectors; sector++) begin
        summary_q[rank_parity].truncated[sector] <= intake_flags_q[sector].truncated;
        summary_q[rank_parity].overflow[sector]  <= intake_flags_q[sector].overflow;
      end
    end
  end

  assign merge_egress_summary_o = summary_q;

  // buffer read, four entries per cycle in address order
  // after a flush the two stages below may still write the output buffer, which is
  // harmless because the next event rewrites it up to its own track count
  logic read_live_s1;
  logic read_parity_s1;
  logic [RankStepWidth-1:0] read_step_s1;
  logic [ReadLanes-1:0] read_valid_s1;
  body_t [ReadLanes-1:0] read_body_s1;

  logic [2:0] owner_drop_s1;
  logic [2:0] dup_drop_s1;
  logic [2:0] owner_drop_read;
  logic [2:0] dup_drop_read;

  always_comb begin
    owner_drop_read = '0;
    dup_drop_read   = '0;
    for (int lane = 0; lane < ReadLanes; lane++) begin
      owner_drop_read = owner_drop_read +
          3'(buffer_owner_drop_q[rank_parity][ReadLanes*rank_step+lane]);
      dup_drop_read = dup_drop_read + 3'(buffer_dup_drop_q[rank_parity][ReadLanes*rank_step+lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_live_s1  <= 1'b0;
      read_valid_s1 <= '0;
      owner_drop_s1 <= '0;
      dup_drop_s1   <= '0;
    end else begin
      read_live_s1  <= rank_live;
      owner_drop_s1 <= rank_live ? owner_drop_read : '0;
      dup_drop_s1   <= rank_live ? dup_drop_read : '0;
      for (int lane = 0; lane < ReadLanes; lane++) begin
        read_valid_s1[lane] <= rank_live & buffer_valid_q[rank_parity][ReadLanes*rank_step+lane];
      end
    end
  end

  // drops are counted as the ranking reads them, at most four per cycle
  assign merge_reg_owner_drop_o = owner_drop_s1;
  assign merge_reg_dup_drop_o   = dup_drop_s1;

  always_ff @(posedge clk_i) begin
    if (rank_live) begin
      read_parity_s1 <= rank_parity;
      read_step_s1   <= rank_step;
      for (int lane = 0; lane < ReadLanes; lane++) begin
        read_body_s1[lane] <= buffer_body_q[rank_parity][ReadLanes*rank_step+lane];
      end
    end
  end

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

  // rank by counting sort
  logic [NumQuality-1:0][TallyWidth-1:0] next_rank_q;
  logic [NumQuality-1:0][TallyWidth-1:0] next_rank_d;
  logic [ ReadLanes-1:0][TallyWidth-1:0] lane_rank;

  always_comb begin
    next_rank_d = next_rank_q;
    for (int lane = 0; lane < ReadLanes; lane++) begin
      lane_rank[lane] = next_rank_q[read_body_s1[lane].quality];
      for (int prior = 0; prior < lane; prior++) begin
        if (read_valid_s1[prior] && read_body_s1[prior].quality == read_body_s1[lane].quality) begin
          lane_rank[lane] = lane_rank[lane] + 1'b1;
        end
      end
      if (read_valid_s1[lane]) begin
        next_rank_d[read_body_s1[lane].quality] = next_rank_d[read_body_s1[lane].quality] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_rank_q <= '0;
    end else if (rank_start) begin
      next_rank_q <= base_q;
    end else if (read_live_s1) begin
      next_rank_q <= next_rank_d;
    end
  end

  logic [ReadLanes-1:0] rank_valid_s2;
  logic [ReadLanes-1:0][AddrWidth-1:0] rank_s2;
  ranked_t [ReadLanes-1:0] rank_track_s2;
  logic rank_parity_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_valid_s2 <= '0;
    end else begin
      rank_valid_s2 <= read_valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_live_s1) begin
      rank_parity_s2 <= read_parity_s1;
      for (int lane = 0; lane < ReadLanes; lane++) begin
        rank_s2[lane] <= AddrWidth'(lane_rank[lane]);
        rank_track_s2[lane].body <= read_body_s1[lane];
        {rank_track_s2[lane].sector, rank_track_s2[lane].cand} <= {read_step_s1, LinkWidth'(lane)};
      end
    end
  end

  // output buffers, rank r at link r mod 4 and slot r div 4
  ranked_t [1:0][Slots-1:0][OutLinks-1:0] out_q;
  logic [Slots-1:0][OutLinks-1:0] out_write;
  ranked_t [Slots-1:0][OutLinks-1:0] out_data;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int link = 0; link < OutLinks; link++) begin
        out_write[slot][link] = 1'b0;
        out_data[slot][link]  = rank_track_s2[0];
        for (int lane = 0; lane < ReadLanes; lane++) begin
          if (rank_valid_s2[lane] && rank_s2[lane] == AddrWidth'(OutLinks * slot + link)) begin
            out_write[slot][link] = 1'b1;
            out_data[slot][link]  = rank_track_s2[lane];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int parity = 0; parity < 2; parity++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int link = 0; link < OutLinks; link++) begin
          if (out_write[slot][link] && rank_parity_s2 == parity[0]) begin
            out_q[parity][slot][link] <= out_data[slot][link];
          end
        end
      end
    end
  end

  // egress read port
  track_lane_t [OutLinks-1:0] egress_track_q;
  ranked_t [OutLinks-1:0] egress_entry;
  logic [OutLinks-1:0] egress_filled;

  always_comb begin
    for (int link = 0; link < OutLinks; link++) begin
      egress_entry[link] = out_q[egress_merge_rd_parity_i][egress_merge_rd_slot_i][link];
      egress_filled[link] = TallyWidth'({egress_merge_rd_slot_i, LinkWidth'(link)}) <
          TallyWidth'(summary_q[egress_merge_rd_parity_i].event_tracks);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      egress_track_q <= '0;
    end else begin
      for (int link = 0; link < OutLinks; link++) begin
        if (egress_filled[link]) begin
          egress_track_q[link] <= '{
              track: '{
                  valid: 1'b1,
                  qpt: egress_entry[link].body.qpt,
                  phi0: egress_entry[link].body.phi0,
                  tanl: egress_entry[link].body.tanl,
                  z0: egress_entry[link].body.z0,
                  mask: egress_entry[link].body.mask,
                  quality: egress_entry[link].body.quality,
                  count: egress_entry[link].body.count
              },
              stub_id: '0,
              sector: egress_entry[link].sector,
              cand: egress_entry[link].cand
          };
        end else begin
          egress_track_q[link] <= '0;
        end
      end
    end
  end

  assign merge_egress_track_o = egress_track_q;

endmodule
