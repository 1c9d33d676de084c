module bht_egress
  import bht_pkg::*;
#(
    parameter bit VertexEnable = 1'b0,
    parameter int unsigned OutLinks = bht_pkg::NumOutLinks,
    parameter int unsigned Slots = bht_pkg::OutSlots
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input sched_t      sched_egress_i,
    input event_desc_t sched_egress_desc_i,
    input logic        sched_egress_table_error_i,

    output logic                               egress_merge_rd_parity_o,
    output logic           [$clog2(Slots)-1:0] egress_merge_rd_slot_o,
    input  track_lane_t    [     OutLinks-1:0] merge_egress_track_i,
    input  merge_summary_t [              1:0] merge_egress_summary_i,
    input  vertex_result_t [              1:0] vertex_egress_result_i,

    output logic [OutLinks-1:0]                tx_valid_o,
    output logic [OutLinks-1:0]                tx_ctrl_o,
    output logic [OutLinks-1:0][WordWidth-1:0] tx_data_o
);

  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned StepIdle = LatEgress + Slots + 1;
  localparam int unsigned StepWidth = $clog2(StepIdle + 1);
  localparam int unsigned StepHeader = LatEgress - 1;
  localparam int unsigned StepFirstSlot = LatEgress;
  localparam int unsigned StepTrailer = LatEgress + Slots;

  // frame sequencing, step counts cycles after the start pulse
  logic busy_q;
  logic [StepWidth-1:0] step_q;
  logic parity_q;
  logic [SlotWidth-1:0] rd_slot_q;
  logic start;

  assign start = sched_egress_i.start & ~flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      step_q   <= '0;
      parity_q <= 1'b0;
    end else if (flush_i) begin
      busy_q <= 1'b0;
    end else if (start) begin
      busy_q   <= 1'b1;
      step_q   <= StepWidth'(1);
      parity_q <= sched_egress_i.index[0];
    end else if (busy_q) begin
      busy_q <= step_q != StepWidth'(StepIdle);
      step_q <= step_q + 1'b1;
    end
  end

  // Slot i is read at step i + 1, two cycles before it is sent. The read slot
  // counts beside the step so that it leaves from a flop, and it resets to 0
  // because a flop set to ones is mapped with an inverter on its output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_slot_q <= '0;
    end else if (start) begin
      rd_slot_q <= SlotWidth'(StepWidth'(1) - StepWidth'(StepHeader));
    end else if (busy_q && !flush_i) begin
      rd_slot_q <= rd_slot_q + 1'b1;
    end
  end

  assign egress_merge_rd_parity_o = parity_q;
  assign egress_merge_rd_slot_o   = rd_slot_q;

  // words
  merge_summary_t summary;
  vertex_result_t vertex;
  out_header_t header;
  logic [NumLinks-1:0] link_error;

  assign summary = merge_egress_summary_i[parity_q];
  assign vertex  = VertexEnable ? vertex_egress_result_i[parity_q] : '0;

  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      link_error[link] = sched_egress_desc_i.link_status[link] != LinkGood &&
          sched_egress_desc_i.link_status[link] != LinkDisabled;
    end
  end

  assign header = '{
          kind: KindHeader,
          event_id: sched_egress_desc_i.event_id,
          vertex_tagged: vertex.found,
          vertex_bin: vertex.bin,
          overflow: summary.overflow,
          truncated: summary.truncated,
          resync: sched_egress_desc_i.resync,
          link_error: link_error
      };

  logic word_header;
  logic word_track;
  logic word_trailer;

  assign word_header = busy_q && step_q == StepWidth'(StepHeader);
  assign word_track = busy_q && step_q >= StepWidth'(StepFirstSlot) &&
      step_q < StepWidth'(StepTrailer);
  assign word_trailer = busy_q && step_q == StepWidth'(StepTrailer);

  // primary window as bin bounds, taken with the header so the track words see no subtract
  localparam int unsigned BinBits = $bits(vertex.bin);
  localparam int unsigned BoundWidth = BinBits + 2;

  logic vertex_found_q;
  logic signed [BoundWidth-1:0] vertex_low_q;
  logic signed [BoundWidth-1:0] vertex_high_q;

  always_ff @(posedge clk_i) begin
    if (word_header) begin
      vertex_found_q <= vertex.found;
      vertex_low_q   <= $signed({2'b00, vertex.bin}) - $signed({2'b00, vertex.window});
      vertex_high_q  <= $signed({2'b00, vertex.bin}) + $signed({2'b00, vertex.window});
    end
  end

  // bin (z0 + 1024) >> 3, where adding half the range flips the sign bit
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic signed [BoundWidth-1:0] track_bin_of(logic signed [Z0Width-1:0] z0);
    return $signed({2'b00, ~z0[Z0Width-1], z0[Z0Width-2-:BinBits-1]});
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [OutLinks-1:0][WordWidth-1:0] word;
  logic [OutLinks-1:0][$bits(CrcInit)-1:0] crc_q;
  logic [OutLinks-1:0][$bits(CrcInit)-1:0] crc_d;

  for (genvar link = 0; link < OutLinks; link++) begin : g_link
    track_word_t track_word;
    out_trailer_t trailer;
    track_t track;
    logic signed [BoundWidth-1:0] track_bin;
    logic primary;

    assign track = merge_egress_track_i[link].track;
    assign track_bin = track_bin_of(track.z0);
    assign primary = vertex_found_q && track_bin >= vertex_low_q && track_bin <= vertex_high_q;

    always_comb begin
      track_word = '0;
      if (track.valid) begin
        track_word = '{
            valid: 1'b1,
            qpt: track.qpt,
            phi0: track.phi0[PhiWidth-1:0],
            tanl: track.tanl,
            z0: track.z0,
            mask: track.mask,
            quality: track.quality,
            vertex: primary,
            sector: merge_egress_track_i[link].sector,
            count: track.count
        };
      end
    end

    assign trailer = '{
            kind: KindTrailer,
            reserved_hi: '0,
            table_error: sched_egress_table_error_i,
            event_tracks: summary.event_tracks,
            reserved_mid: '0,
            link_tracks: summary.link_tracks[link],
            crc: crc_q[link]
        };

    always_comb begin
      word[link] = '0;
      if (word_header) begin
        word[link] = header;
      end else if (word_track) begin
        word[link] = track_word;
      end else if (word_trailer) begin
        word[link] = trailer;
      end
    end

    assign crc_d[link] = crc32_update(word_header ? CrcInit : crc_q[link], word[link]);

    always_ff @(posedge clk_i) begin
      if (word_header || word_track) begin
        crc_q[link] <= crc_d[link];
      end
    end
  end

  // output flops
  logic [OutLinks-1:0] tx_valid_q;
  logic [OutLinks-1:0] tx_ctrl_q;
  logic [OutLinks-1:0][WordWidth-1:0] tx_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q <= '0;
      tx_ctrl_q  <= '0;
      tx_data_q  <= '0;
    end else if (flush_i) begin
      tx_valid_q <= '0;
      tx_ctrl_q  <= '0;
      tx_data_q  <= '0;
    end else begin
      tx_valid_q <= {OutLinks{word_header | word_track | word_trailer}};
      tx_ctrl_q  <= {OutLinks{word_header | word_trailer}};
      tx_data_q  <= word;
    end
  end

  assign tx_valid_o = tx_valid_q;
  assign tx_ctrl_o  = tx_ctrl_q;
  assign tx_data_o  = tx_data_q;

endmodule
