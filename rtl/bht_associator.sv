module bht_associator
  import bht_pkg::*;
#(
    parameter int unsigned Cols = NumCols,
    parameter int unsigned SlotDepth = SectorCap / 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input sched_t      sched_assoc_i,
    // verilator lint_off UNUSEDSIGNAL
    // only k_field and the link status are used here
    input cfg_t        sched_assoc_cfg_i,
    input event_desc_t sched_assoc_desc_i,
    // verilator lint_on UNUSEDSIGNAL

    input candidate_t    [1:0][NumCands-1:0] peak_assoc_list_i,
    input sector_flags_t [1:0]               peak_assoc_flags_i,

    output logic                                  assoc_store_rd_en_o,
    output logic         [StubStoreAddrWidth-1:0] assoc_store_rd_addr_o,
    input  sector_stub_t [                   1:0] store_assoc_rd_data_i,

    input  logic                               line_sector_rd_parity_i,
    input  logic          [CandIndexWidth-1:0] line_sector_rd_cand_i,
    output assoc_cand_t                        sector_line_rd_data_o,
    output sector_flags_t [               1:0] sector_merge_flags_o
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned ReadCountWidth = $clog2(SlotDepth);
  localparam int unsigned AddrWidth = StubStoreAddrWidth;
  localparam int unsigned KeepWidth = $clog2(StubsPerLayer + 1);

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic parity;
  } ctl_t;

  // read sequencer
  logic read_busy_q;
  logic read_live;
  logic [ReadCountWidth-1:0] read_step;
  logic read_parity;
  logic [AddrWidth-1:0] read_addr_q;
  logic [AddrWidth-1:0] slot_base;
  ctl_t issue;

  // per-parity event context
  candidate_t [1:0][NumCands-1:0] cand_work_q;
  sector_flags_t [1:0] flags_work_q;
  logic [1:0][KWidth-1:0] k_field_q;
  logic [1:0][NumLinks-1:0] link_good_q;
  logic [NumLinks-1:0] link_good;

  // stub pipeline
  ctl_t ctl_rd_q;
  ctl_t ctl_s1;
  sector_stub_t [NumLanes-1:0] stub_s1;
  ctl_t [LatBin-1:0] ctl_bin_q;
  logic [LatBin-1:0][NumLanes-1:0][LayerIdWidth-1:0] layer_bin_q;
  logic [LatBin-1:0][NumLanes-1:0][ZWidth-1:0] z_bin_q;
  stub_id_t [LatBin-1:0][NumLanes-1:0] id_bin_q;
  col_bin_t [NumLanes-1:0][Cols-1:0] lane_bins;
  ctl_t ctl_s2;
  logic [NumLanes-1:0][NumCands-1:0] match_s2;
  logic [NumLanes-1:0][NumCands-1:0][ResidualWidth-1:0] residual_s2;
  logic [NumLanes-1:0][LayerIdWidth-1:0] layer_s2;
  logic [NumLanes-1:0][ZWidth-1:0] z_s2;
  stub_id_t [NumLanes-1:0] id_s2;

  // slot assignment
  logic [NumCands-1:0][NumLayers-1:0][KeepWidth-1:0] kept_q;
  logic [NumCands-1:0][NumLayers-1:0][KeepWidth-1:0] kept_d;
  logic [NumCands-1:0][NumLayers-1:0][StubsPerLayer-1:0] slot_we;
  assoc_stub_t [NumCands-1:0][NumLayers-1:0][StubsPerLayer-1:0] slot_wdata;

  // candidate-stub buffer
  logic [1:0] stub_we;
  logic [1:0] stub_clear;
  logic [1:0] hold_we;
  candidate_t [1:0][NumCands-1:0] cand_buf_q;
  sector_flags_t [1:0] flags_buf_q;
  logic [1:0][NumCands-1:0][NumLayers-1:0][StubsPerLayer-1:0] stub_valid_q;
  logic [1:0][NumCands-1:0][NumLayers-1:0][StubsPerLayer-1:0][ResidualWidth-1:0] stub_residual_q;
  logic [1:0][NumCands-1:0][NumLayers-1:0][StubsPerLayer-1:0][ZWidth-1:0] stub_z_q;
  stub_id_t [1:0][NumCands-1:0][NumLayers-1:0][StubsPerLayer-1:0] stub_id_q;
  assoc_cand_t rd_data_d;
  assoc_cand_t rd_data_q;

  // read sequencer
  assign slot_base = AddrWidth'(sched_assoc_i.index) * AddrWidth'(SlotDepth);

  // the held parity is not needed, because the reads end with the last step
  // verilator lint_off PINCONNECTEMPTY
  bht_event_seq #(
      .Steps(SlotDepth)
  ) u_read_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .start_i          (sched_assoc_i.start),
      .start_parity_i   (sched_assoc_i.index[0]),
      .seq_busy_o       (read_busy_q),
      .seq_live_o       (read_live),
      .seq_step_o       (read_step),
      .seq_parity_o     (read_parity),
      .seq_held_parity_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i) begin
    if (read_live) begin
      read_addr_q <= sched_assoc_i.start ? slot_base + AddrWidth'(1) : read_addr_q + 1'b1;
    end
  end

  assign issue = '{
          valid: read_live && !flush_i,
          first: sched_assoc_i.start,
          last: !sched_assoc_i.start && read_busy_q && read_step == ReadCountWidth'(SlotDepth - 1),
          parity: read_parity
      };

  assign assoc_store_rd_en_o = issue.valid;
  assign assoc_store_rd_addr_o = sched_assoc_i.start ? slot_base : read_addr_q;

  // event context, one copy per parity
  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    assign link_good[link] = sched_assoc_desc_i.link_status[link] == LinkGood;
  end

  for (genvar parity = 0; parity < 2; parity++) begin : g_context
    always_ff @(posedge clk_i) begin
      if (sched_assoc_i.start && sched_assoc_i.index[0] == parity) begin
        cand_work_q[parity]  <= peak_assoc_list_i[parity];
        flags_work_q[parity] <= peak_assoc_flags_i[parity];
        k_field_q[parity]    <= sched_assoc_cfg_i.k_field;
        link_good_q[parity]  <= link_good;
      end
    end
  end

  // store data, link status folded into the stub valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_rd_q <= '0;
      ctl_s1   <= '0;
    end else if (flush_i) begin
      ctl_rd_q <= '0;
      ctl_s1   <= '0;
    end else begin
      ctl_rd_q <= issue;
      ctl_s1   <= ctl_rd_q;
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_intake
    logic good;

    assign good = store_assoc_rd_data_i[lane].link < LinkIdWidth'(NumLinks)
        && link_good_q[ctl_rd_q.parity][store_assoc_rd_data_i[lane].link];

    always_ff @(posedge clk_i) begin
      if (ctl_rd_q.valid) begin
        stub_s1[lane]       <= store_assoc_rd_data_i[lane];
        stub_s1[lane].valid <= store_assoc_rd_data_i[lane].valid && good;
      end else begin
        stub_s1[lane].valid <= 1'b0;
      end
    end

    bht_bin_rows #(
        .Cols(Cols)
    ) u_bin_rows (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .k_field_i(k_field_q[ctl_s1.parity]),
        .stub_i   (stub_s1[lane]),
        .bin_o    (lane_bins[lane])
    );
  end

  // align control, layer and z with the lane_bins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_bin_q <= '0;
    end else if (flush_i) begin
      ctl_bin_q <= '0;
    end else begin
      ctl_bin_q <= {ctl_bin_q[LatBin-2:0], ctl_s1};
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_align
    always_ff @(posedge clk_i) begin
      layer_bin_q[0][lane] <= stub_s1[lane].layer;
      z_bin_q[0][lane]     <= stub_s1[lane].z;
      id_bin_q[0][lane]    <= '{link: stub_s1[lane].link, index: stub_s1[lane].index};
      for (int stage = 1; stage < LatBin; stage++) begin
        layer_bin_q[stage][lane] <= layer_bin_q[stage-1][lane];
        z_bin_q[stage][lane]     <= z_bin_q[stage-1][lane];
        id_bin_q[stage][lane]    <= id_bin_q[stage-1][lane];
      end
    end
  end

  // compare with all candidates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_s2 <= '0;
    end else if (flush_i) begin
      ctl_s2 <= '0;
    end else begin
      ctl_s2 <= ctl_bin_q[LatBin-1];
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_compare
    for (genvar cand = 0; cand < NumCands; cand++) begin : g_cand
      logic                    cand_valid;
      logic     [RowWidth-1:0] cand_row;
      logic     [ColWidth-1:0] cand_col;
      col_bin_t                bin;

      assign cand_valid = cand_work_q[ctl_bin_q[LatBin-1].parity][cand].valid;
      assign cand_row = cand_work_q[ctl_bin_q[LatBin-1].parity][cand].row;
      assign cand_col = cand_work_q[ctl_bin_q[LatBin-1].parity][cand].col;
      assign bin = lane_bins[lane][cand_col];

      always_ff @(posedge clk_i) begin
        match_s2[lane][cand] <= ctl_bin_q[LatBin-1].valid && cand_valid && bin.valid
            && bin.row == cand_row;
        residual_s2[lane][cand] <= bin.residual;
      end
    end

    always_ff @(posedge clk_i) begin
      layer_s2[lane] <= layer_bin_q[LatBin-1][lane];
      z_s2[lane]     <= z_bin_q[LatBin-1][lane];
      id_s2[lane]    <= id_bin_q[LatBin-1][lane];
    end
  end

  // first two stubs per candidate and layer, lane 0 ahead of lane 1
  for (genvar cand = 0; cand < NumCands; cand++) begin : g_keep
    for (genvar layer = 0; layer < NumLayers; layer++) begin : g_layer
      logic [KeepWidth-1:0] kept;
      logic hit0;
      logic hit1;
      assoc_stub_t stub0;
      assoc_stub_t stub1;

      assign kept  = ctl_s2.first ? '0 : kept_q[cand][layer];
      assign hit0  = match_s2[0][cand] && layer_s2[0] == 3'(layer);
      assign hit1  = match_s2[1][cand] && layer_s2[1] == 3'(layer);
      assign stub0 = '{valid: 1'b1, residual: residual_s2[0][cand], z: z_s2[0], id: id_s2[0]};
      assign stub1 = '{valid: 1'b1, residual: residual_s2[1][cand], z: z_s2[1], id: id_s2[1]};

      always_comb begin
        slot_we[cand][layer] = '0;
        slot_wdata[cand][layer] = {stub1, stub1};
        if (kept == KeepWidth'(0)) begin
          slot_we[cand][layer][0] = hit0 || hit1;
          slot_we[cand][layer][1] = hit0 && hit1;
          slot_wdata[cand][layer][0] = hit0 ? stub0 : stub1;
        end else if (kept == KeepWidth'(1)) begin
          slot_we[cand][layer][1] = hit0 || hit1;
          slot_wdata[cand][layer][1] = hit0 ? stub0 : stub1;
        end
        if (!ctl_s2.valid) begin
          slot_we[cand][layer] = '0;
        end

        kept_d[cand][layer] = kept;
        if (kept != KeepWidth'(StubsPerLayer)) begin
          kept_d[cand][layer] = kept + KeepWidth'(hit0) + KeepWidth'(hit1);
          if (kept_d[cand][layer] > KeepWidth'(StubsPerLayer)) begin
            kept_d[cand][layer] = KeepWidth'(StubsPerLayer);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '0;
    end else if (ctl_s2.valid) begin
      kept_q <= kept_d;
    end
  end

  // candidate-stub buffer
  for (genvar parity = 0; parity < 2; parity++) begin : g_buffer
    assign stub_we[parity]    = ctl_s2.valid && ctl_s2.parity == parity;
    assign stub_clear[parity] = stub_we[parity] && ctl_s2.first;
    assign hold_we[parity]    = stub_we[parity] && ctl_s2.last;

    for (genvar cand = 0; cand < NumCands; cand++) begin : g_cand
      for (genvar layer = 0; layer < NumLayers; layer++) begin : g_layer
        for (genvar slot = 0; slot < StubsPerLayer; slot++) begin : g_slot
          logic write;

          assign write = stub_we[parity] && slot_we[cand][layer][slot];

          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              stub_valid_q[parity][cand][layer][slot] <= 1'b0;
            end else if (write || stub_clear[parity]) begin
              stub_valid_q[parity][cand][layer][slot] <= write;
            end
          end

          always_ff @(posedge clk_i) begin
            if (write) begin
              stub_residual_q[parity][cand][layer][slot] <= slot_wdata[cand][layer][slot].residual;
              stub_z_q[parity][cand][layer][slot] <= slot_wdata[cand][layer][slot].z;
              stub_id_q[parity][cand][layer][slot] <= slot_wdata[cand][layer][slot].id;
            end
          end
        end
      end
    end

    // bins and flags change only at the end of association to keep the previous event readable
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cand_buf_q[parity]  <= '0;
        flags_buf_q[parity] <= '0;
      end else if (hold_we[parity]) begin
        cand_buf_q[parity]  <= cand_work_q[parity];
        flags_buf_q[parity] <= flags_work_q[parity];
      end
    end
  end

  // read port, empty slots read as zero
  always_comb begin
    rd_data_d.bin = cand_buf_q[line_sector_rd_parity_i][line_sector_rd_cand_i];
    for (int layer = 0; layer < NumLayers; layer++) begin
      for (int slot = 0; slot < StubsPerLayer; slot++) begin
        rd_data_d.stubs[layer][slot] = '0;
        if (stub_valid_q[line_sector_rd_parity_i][line_sector_rd_cand_i][layer][slot]) begin
          rd_data_d.stubs[layer][slot] = '{
              valid: 1'b1,
              residual:
              stub_residual_q[
              line_sector_rd_parity_i
              ][
              line_sector_rd_cand_i
              ][
              layer
              ][
              slot
              ],
              z: stub_z_q[line_sector_rd_parity_i][line_sector_rd_cand_i][layer][slot],
              id: stub_id_q[line_sector_rd_parity_i][line_sector_rd_cand_i][layer][slot]
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rd_data_q <= rd_data_d;
  end

  assign sector_line_rd_data_o = rd_data_q;
  assign sector_merge_flags_o  = flags_buf_q;

endmodule
