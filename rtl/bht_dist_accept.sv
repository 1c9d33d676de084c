module bht_dist_accept
  import bht_pkg::*;
#(
    parameter int unsigned NumLanes = NumPairs,
    parameter int unsigned Cap = SectorCap,
    localparam int unsigned LaneCountWidth = $clog2(NumLanes + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic intake_accept_open_s3_i,
    input logic intake_accept_first_s3_i,
    input logic [SchedIndexWidth-1:0] intake_accept_number_s3_i,
    input logic [NumLanes-1:0][NumSectors-1:0] lane_accept_member_s3_i,
    input dist_payload_t [NumLanes-1:0] lane_accept_payload_s3_i,
    output logic [NumSectors-1:0][NumLanes-1:0] accept_fifo_valid_o,
    output logic [NumSectors-1:0][NumLanes-1:0][LaneCountWidth-1:0] accept_fifo_offset_o,
    output dist_entry_t [NumSectors-1:0][NumLanes-1:0] accept_fifo_entry_o,
    output logic [NumSectors-1:0][1:0] accept_pop_trunc_flag_o,
    output logic [NumSectors-1:0][TruncCountWidth-1:0] dist_reg_trunc_o
);

  localparam int unsigned CapWidth = $clog2(Cap + 1);
  localparam int unsigned TruncWidth = TruncCountWidth;

  logic first_s3;
  logic [SchedIndexWidth-1:0] number_s3;
  logic parity_s3;
  logic [NumLanes-1:0][NumSectors-1:0] member_s3;
  dist_payload_t [NumLanes-1:0] payload_s3;

  assign first_s3   = intake_accept_first_s3_i;
  assign number_s3  = intake_accept_number_s3_i;
  assign parity_s3  = number_s3[0];
  assign member_s3  = lane_accept_member_s3_i;
  assign payload_s3 = lane_accept_payload_s3_i;

  for (genvar sector = 0; sector < NumSectors; sector++) begin : g_sector
    localparam int unsigned PhiSector = sector % NumPhiSectors;

    logic [CapWidth-1:0] accepted_q;
    logic [CapWidth-1:0] accepted_d;
    logic [CapWidth-1:0] taken;
    logic [CapWidth-1:0] room;
    logic [NumLanes-1:0][LaneCountWidth-1:0] prefix;
    logic [LaneCountWidth-1:0] offered_count;
    logic [LaneCountWidth-1:0] accepted_count;
    logic [TruncWidth-1:0] trunc_count_q;
    logic [1:0] trunc_flag_q;
    logic [1:0] trunc_flag_d;

    // first copies of the event up to the cap
    assign taken = first_s3 ? '0 : accepted_q;
    assign room  = CapWidth'(Cap) - taken;

    // each lane counts the member lanes below it on its own, to keep the adders parallel
    always_comb begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        prefix[lane] = '0;
        for (int lower = 0; lower < lane; lower++) begin
          prefix[lane] = prefix[lane] + LaneCountWidth'(member_s3[lower][sector]);
        end
        accept_fifo_valid_o[sector][lane] = member_s3[lane][sector] && 32'(prefix[lane]) < 32'(room);
      end
      offered_count  = prefix[NumLanes-1] + LaneCountWidth'(member_s3[NumLanes-1][sector]);
      accepted_count = (32'(offered_count) < 32'(room)) ? offered_count : LaneCountWidth'(room);
    end

    assign accepted_d = taken + CapWidth'(accepted_count);

    always_comb begin
      trunc_flag_d = trunc_flag_q;
      if (first_s3) begin
        trunc_flag_d[parity_s3] = 1'b0;
      end
      if (offered_count != accepted_count) begin
        trunc_flag_d[parity_s3] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        accepted_q    <= '0;
        trunc_flag_q  <= '0;
        trunc_count_q <= '0;
      end else if (flush_i) begin
        accepted_q    <= '0;
        trunc_flag_q  <= '0;
        trunc_count_q <= '0;
      end else begin
        if (intake_accept_open_s3_i) begin
          accepted_q   <= accepted_d;
          trunc_flag_q <= trunc_flag_d;
        end
        trunc_count_q <= TruncWidth'(offered_count - accepted_count);
      end
    end

    // local frame of this sector
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_write
      assign accept_fifo_entry_o[sector][lane] = '{
              tag: number_s3,
              link: payload_s3[lane].link,
              index: payload_s3[lane].index,
              layer: payload_s3[lane].layer,
              radius: payload_s3[lane].radius,
              phi: payload_s3[lane].phi_local[PhiSector],
              z: payload_s3[lane].z,
              col_lo: payload_s3[lane].col_lo,
              col_hi: payload_s3[lane].col_hi
          };
    end

    assign accept_fifo_offset_o[sector] = prefix;
    assign accept_pop_trunc_flag_o[sector] = trunc_flag_q;
    assign dist_reg_trunc_o[sector] = trunc_count_q;
  end

endmodule
