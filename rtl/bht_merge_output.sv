module bht_merge_output
  import bht_pkg::*;
#(
    parameter int unsigned Sectors = bht_pkg::NumSectors,
    parameter int unsigned Candidates = bht_pkg::NumCands,
    parameter int unsigned OutLinks = bht_pkg::NumOutLinks,
    localparam int unsigned NumTracks = Sectors * Candidates,
    localparam int unsigned AddrWidth = $clog2(NumTracks),
    localparam int unsigned Slots = NumTracks / OutLinks
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          [OutLinks-1:0]                              rank_out_valid_s2_i,
    input logic          [OutLinks-1:0][              AddrWidth-1:0] rank_out_rank_s2_i,
    input merge_ranked_t [OutLinks-1:0]                              rank_out_track_s2_i,
    input logic                                                      rank_out_parity_s2_i,
    input logic          [         1:0][TrailerEventTracksWidth-1:0] rank_out_event_tracks_i,

    input  logic                            egress_merge_rd_parity_i,
    input  logic        [$clog2(Slots)-1:0] egress_merge_rd_slot_i,
    output track_lane_t [     OutLinks-1:0] merge_egress_track_o
);

  localparam int unsigned ReadLanes = OutLinks;
  localparam int unsigned LinkWidth = $clog2(OutLinks);
  localparam int unsigned TallyWidth = $clog2(NumTracks + 1);

  // rank stage, registered in bht_merge_rank
  logic [ReadLanes-1:0] rank_valid_s2;
  logic [ReadLanes-1:0][AddrWidth-1:0] rank_s2;
  merge_ranked_t [ReadLanes-1:0] rank_track_s2;
  logic rank_parity_s2;

  assign rank_valid_s2  = rank_out_valid_s2_i;
  assign rank_s2        = rank_out_rank_s2_i;
  assign rank_track_s2  = rank_out_track_s2_i;
  assign rank_parity_s2 = rank_out_parity_s2_i;

  // output buffers, rank r at link r mod 4 and slot r div 4
  merge_ranked_t [1:0][Slots-1:0][OutLinks-1:0] out_q;
  logic [Slots-1:0][OutLinks-1:0] out_write;
  merge_ranked_t [Slots-1:0][OutLinks-1:0] out_data;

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
  merge_ranked_t [OutLinks-1:0] egress_entry;
  logic [OutLinks-1:0] egress_filled;

  always_comb begin
    for (int link = 0; link < OutLinks; link++) begin
      egress_entry[link] = out_q[egress_merge_rd_parity_i][egress_merge_rd_slot_i][link];
      egress_filled[link] = TallyWidth'({egress_merge_rd_slot_i, LinkWidth'(link)}) <
          TallyWidth'(rank_out_event_tracks_i[egress_merge_rd_parity_i]);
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
