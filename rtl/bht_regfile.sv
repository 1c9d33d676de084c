module bht_regfile
  import bht_pkg::*;
#(
    parameter bit EstimatorEnable = 1'b0,
    parameter bit VertexEnable = 1'b0,
    parameter int unsigned Links = bht_pkg::NumLinks,
    parameter int unsigned Pairs = bht_pkg::NumPairs,
    parameter int unsigned Sectors = bht_pkg::NumSectors,
    parameter int unsigned Pipes = bht_pkg::NumPipes
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [15:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    // protection is ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ 2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    input logic         align_reg_period_start_i,
    input logic         align_reg_locked_i,
    input logic         align_reg_desc_valid_i,
    // only the event ID is kept
    // verilator lint_off UNUSEDSIGNAL
    input event_desc_t  align_reg_desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input align_count_t align_reg_count_i,

    input logic [         Pairs-1:0]                      geom_reg_bend_drop_i,
    input logic [       Sectors-1:0][TruncCountWidth-1:0] dist_reg_trunc_i,
    input logic [       Sectors-1:0]                      sector_reg_overflow_i,
    input logic [         Pipes-1:0]                      line_reg_reject_i,
    input logic [MergeDropWidth-1:0]                      merge_reg_owner_drop_i,
    input logic [MergeDropWidth-1:0]                      merge_reg_dup_drop_i,

    output cfg_t     reg_cfg_o,
    output logic     reg_align_relock_o,
    output lut_req_t reg_geom_lut_o,

    input  logic      [Pairs-1:0]                geom_reg_lut_ack_i,
    input  logic      [Pairs-1:0][WordWidth-1:0] geom_reg_lut_rdata_i,
    input  logic      [Pairs-1:0]                geom_reg_lut_error_i,
    input  geom_ecc_t [Pairs-1:0]                geom_reg_ecc_i,
    output logic                                 reg_geom_scrub_o,

    input logic             reset_reg_upset_i,
    input logic             align_reg_upset_i,
    input logic             sched_reg_upset_i,
    input logic [Pairs-1:0] geom_reg_upset_i,
    input logic             dist_reg_upset_i
);

  localparam int unsigned WordAddrWidth = 14;
  localparam int unsigned PairWidth = 5;
  localparam int unsigned EntryWidth = LutIndexWidth;
  localparam int unsigned LinkIndexWidth = 5;
  localparam int unsigned KindIndexWidth = 3;
  localparam int unsigned StageIndexWidth = 4;
  localparam int unsigned CountAddrWidth = 10;
  localparam logic [31:0] BuildValue = {
    16'(latency(EstimatorEnable)), 8'(SkewBudget), 6'b0, VertexEnable, EstimatorEnable
  };

  // staging word layout
  typedef enum logic [StageIndexWidth-1:0] {
    StageLinkEnable = 4'd0,
    StageHough = 4'd1,
    StagePhiBoundary = 4'd2,
    StagePhiOrigin = 4'd3,
    StageEtaLow = 4'd4,
    StageEtaHigh = 4'd5,
    StageCuts = 4'd6,
    StageGain = 4'd7
  } stage_word_e;

  localparam int unsigned StageWeightFirst = 8;
  localparam int unsigned WeightsPerWord = 4;

  function automatic logic [31:0] stage_read(cfg_t cfg, logic [StageIndexWidth-1:0] index);
    logic [31:0] word;
    word = '0;
    case (index)
      StageLinkEnable: word[NumLinks-1:0] = cfg.link_enable;
      StageHough: begin
        word[15:0]  = cfg.k_field;
        word[23:16] = cfg.bend_tol;
        word[26:24] = cfg.peak_threshold;
        word[30:28] = cfg.min_layers;
      end
      StagePhiBoundary: begin
        word[13:0]  = cfg.phi_boundary;
        word[27:16] = cfg.phi_margin;
      end
      StagePhiOrigin: begin
        word[13:0]  = cfg.phi_origin[0];
        word[29:16] = cfg.phi_origin[1];
      end
      StageEtaLow: begin
        word[11:0]  = cfg.eta_boundary[0];
        word[27:16] = cfg.eta_boundary[1];
      end
      StageEtaHigh: begin
        word[11:0]  = cfg.eta_boundary[2];
        word[27:16] = cfg.eta_margin;
      end
      StageCuts: begin
        word[11:0]  = cfg.residual_cut;
        word[27:16] = cfg.chi2_cut;
      end
      StageGain: begin
        word[15:0]  = cfg.qpt_gain;
        word[23:16] = cfg.vertex_window;
      end
      default: begin
        word = cfg.vertex_weight[WeightsPerWord*(int'(index)-StageWeightFirst)+:WeightsPerWord];
      end
    endcase
    return word;
  endfunction

  function automatic cfg_t stage_write(cfg_t cfg, logic [StageIndexWidth-1:0] index,
                                       logic [31:0] word);
    cfg_t next;
    next = cfg;
    case (index)
      StageLinkEnable: next.link_enable = word[NumLinks-1:0];
      StageHough: begin
        next.k_field = word[15:0];
        next.bend_tol = word[23:16];
        next.peak_threshold = word[26:24];
        next.min_layers = word[30:28];
      end
      StagePhiBoundary: begin
        next.phi_boundary = word[13:0];
        next.phi_margin   = word[27:16];
      end
      StagePhiOrigin: begin
        next.phi_origin[0] = word[13:0];
        next.phi_origin[1] = word[29:16];
      end
      StageEtaLow: begin
        next.eta_boundary[0] = word[11:0];
        next.eta_boundary[1] = word[27:16];
      end
      StageEtaHigh: begin
        next.eta_boundary[2] = word[11:0];
        next.eta_margin = word[27:16];
      end
      StageCuts: begin
        next.residual_cut = word[11:0];
        next.chi2_cut = word[27:16];
      end
      StageGain: begin
        next.qpt_gain = word[15:0];
        next.vertex_window = word[23:16];
      end
      default: begin
        next.vertex_weight[WeightsPerWord*(int'(index)-StageWeightFirst)+:WeightsPerWord] = word;
      end
    endcase
    return next;
  endfunction

  // address decode
  logic [WordAddrWidth-1:0] word_addr;
  logic [WordAddrWidth-1:0] lut_offset;
  logic [PairWidth-1:0] lut_pair;
  logic [EntryWidth-1:0] lut_entry;
  logic lut_high;
  logic [LinkIndexWidth-1:0] link_index;
  logic [KindIndexWidth-1:0] kind_index;
  logic [StageIndexWidth-1:0] stage_index;

  assign word_addr = paddr_i[15:2];
  assign lut_offset = word_addr - AddrLutBase[15:2];
  assign lut_pair = lut_offset[13:9];
  assign lut_entry = lut_offset[8:1];
  assign lut_high = lut_offset[0];
  assign link_index = paddr_i[9:5];
  assign kind_index = paddr_i[4:2];
  assign stage_index = paddr_i[5:2];

  logic hit_id;
  logic hit_build;
  logic hit_ctrl;
  logic hit_status;
  logic hit_scrub;
  logic hit_table_error;
  logic hit_stage;
  logic hit_active;
  logic hit_link_count;
  logic hit_trunc_count;
  logic hit_overflow_count;
  logic hit_total_count;
  logic hit_count;
  logic hit_lut;
  logic mapped;
  logic writable;

  assign hit_id = word_addr == AddrId[15:2];
  assign hit_build = word_addr == AddrBuild[15:2];
  assign hit_ctrl = word_addr == AddrCtrl[15:2];
  assign hit_status = word_addr == AddrStatus[15:2];
  assign hit_scrub = word_addr == AddrScrub[15:2];
  assign hit_table_error = word_addr == AddrTableError[15:2];
  assign hit_stage = paddr_i[15:6] == AddrStageBase[15:6];
  assign hit_active = paddr_i[15:6] == AddrActiveBase[15:6];
  assign hit_link_count = paddr_i[15:10] == AddrLinkCountBase[15:10] &&
      int'(link_index) < Links && int'(kind_index) < NumErrorKinds;
  assign hit_trunc_count = paddr_i[15:5] == AddrTruncCountBase[15:5];
  assign hit_overflow_count = paddr_i[15:5] == AddrOverflowCountBase[15:5];
  // the single counters fill one block of words
  assign hit_total_count = word_addr >= AddrBendDropCount[15:2] &&
      word_addr <= AddrUpsetCount[15:2];
  assign hit_count = hit_link_count | hit_trunc_count | hit_overflow_count | hit_total_count;
  assign hit_lut = paddr_i >= AddrLutBase && int'(lut_pair) < Pairs;

  assign mapped = hit_id | hit_build | hit_ctrl | hit_status | hit_scrub | hit_table_error |
      hit_stage | hit_active | hit_count | hit_lut;
  assign writable = hit_ctrl | hit_scrub | hit_stage | hit_lut;

  // access phase
  logic access;
  logic error;
  logic table_op;
  logic table_start;
  logic table_done;
  logic write_fail;
  logic read_fail;
  logic done;
  logic write_done;

  typedef struct packed {
    logic write;
    logic [LutPairWidth-1:0] pair;
    logic [LutIndexWidth-1:0] index;
  } table_request_t;

  logic request_valid_q;
  table_request_t request_q;
  table_request_t request_next;
  logic request_valid_upset;
  logic request_fields_upset;
  logic request_upset;
  logic [CodeWidth-1:0] code;
  logic [CodeWidth-1:0] wcode_q;
  logic read_decode_q;
  logic read_ready_q;
  logic [LutPairWidth-1:0] read_pair_q;
  logic [31:0] hold_q;
  logic hold_upset;
  logic hold_load;
  logic hold_full_q;
  logic hold_full_upset;

  assign access = psel_i & penable_i;
  // a high-word table write fails until a low word is held
  assign error = ~mapped | (pwrite_i & (~writable | pstrb_i != 4'b1111 |
      (hit_lut & lut_high & ~hold_full_q)));

  // a low-word table write only fills the holding register
  assign table_op = hit_lut & ~error & ~(pwrite_i & ~lut_high);
  assign table_start = access & table_op & ~request_valid_q & ~read_decode_q & ~read_ready_q;
  assign table_done = request_valid_q & geom_reg_lut_ack_i[request_q.pair];

  // a table access fails on an uncorrectable held word or entry
  assign write_fail = table_done & request_q.write & geom_reg_lut_error_i[request_q.pair];
  assign read_fail = read_ready_q & geom_reg_lut_error_i[read_pair_q];

  // the synchronized reset gates the response, so the first cycle out of reset completes
  assign done = rst_ni & access & (~table_op | (table_done & request_q.write) | read_ready_q);
  assign write_done = done & pwrite_i & ~error;

  assign pready_o = done;
  assign pslverr_o = done & (error | write_fail | read_fail);

  // table request, held until the pair acknowledges
  assign request_next = '{write: pwrite_i, pair: LutPairWidth'(lut_pair), index: lut_entry};

  // The synchronized reset asserts between edges, and the table macro may be
  // writing at the next one. The valid bit is therefore reset only at an edge and
  // the fields and the code word are never reset, so the macro inputs stay still
  // between edges.
  bht_tmr_reg #(
      .Width    (1),
      .ResetMode(ResetSync)
  ) u_tmr_request_valid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (table_start | table_done),
      .d_i    (table_start),
      .q_o    (request_valid_q),
      .upset_o(request_valid_upset)
  );

  bht_tmr_reg #(
      .Width    ($bits(table_request_t)),
      .ResetMode(ResetNone)
  ) u_tmr_request_fields (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (table_start),
      .d_i    (request_next),
      .q_o    (request_q),
      .upset_o(request_fields_upset)
  );

  assign request_upset = request_valid_upset | request_fields_upset;

  // write data held as a code word
  bht_ecc_encode u_encode (
      .data_i({pwdata_i, hold_q}),
      .code_o(code)
  );

  always_ff @(posedge clk_i) begin
    if (table_start) begin
      wcode_q <= code;
    end
  end

  assign reg_geom_lut_o = '{
          req: request_valid_q,
          write: request_q.write,
          pair: request_q.pair,
          index: request_q.index,
          wcode: wcode_q
      };

  // Read data leave the decoder two cycles after the acknowledge. These flops
  // hold off the next request, so they too are reset only at an edge.
  // verilator lint_off SYNCASYNCNET
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_decode_q <= 1'b0;
      read_ready_q  <= 1'b0;
    end else begin
      read_decode_q <= table_done & ~request_q.write;
      read_ready_q  <= read_decode_q;
    end
  end
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk_i) begin
    if (table_done) begin
      read_pair_q <= request_q.pair;
    end
  end

  // Low word of the next table write and its full flag. Both are reset at an
  // edge, because they feed the code word and the table request.
  assign hold_load = write_done & hit_lut & ~lut_high;

  bht_tmr_reg #(
      .Width    (32),
      .ResetMode(ResetSync)
  ) u_tmr_hold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (hold_load),
      .d_i    (pwdata_i),
      .q_o    (hold_q),
      .upset_o(hold_upset)
  );

  bht_tmr_reg #(
      .Width    (1),
      .ResetMode(ResetSync)
  ) u_tmr_hold_full (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (hold_load),
      .d_i    (1'b1),
      .q_o    (hold_full_q),
      .upset_o(hold_full_upset)
  );

  // control actions
  logic ctrl_write;
  logic commit;
  logic clear;

  assign ctrl_write = write_done & hit_ctrl;
  assign commit = ctrl_write & pwdata_i[0];
  assign clear = ctrl_write & pwdata_i[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_align_relock_o <= 1'b0;
    end else begin
      reg_align_relock_o <= ctrl_write & pwdata_i[1];
    end
  end

  // scrub enable, reset at an edge as it drives the table port
  logic scrub_q;
  logic scrub_upset;

  bht_tmr_reg #(
      .Width    (1),
      .ResetMode(ResetSync)
  ) u_tmr_scrub (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_done & hit_scrub),
      .d_i    (pwdata_i[0]),
      .q_o    (scrub_q),
      .upset_o(scrub_upset)
  );

  assign reg_geom_scrub_o = scrub_q;

  // staging and active sets
  cfg_t staging_q;
  cfg_t active_q;
  cfg_t cfg_q;
  logic pending_q;
  logic staging_upset;
  logic active_upset;
  logic pending_upset;
  logic relock_sent_q;
  logic staging_update;
  cfg_t staging_updated;
  logic apply;
  logic pending_held;
  cfg_t staging_next;
  cfg_t active_next;
  logic pending_next;
  logic locked_next;

  assign staging_update = write_done & hit_stage;
  assign staging_updated = stage_write(staging_q, stage_index, pwdata_i);

  // a commit left pending by a re-lock waits for the first period start after the next lock
  assign apply = align_reg_locked_i ? (pending_q & align_reg_period_start_i) : commit;
  assign pending_held = commit | (pending_q & ~align_reg_period_start_i);

  bht_tmr_reg #(
      .Width     ($bits(cfg_t)),
      .ResetValue(CfgReset)
  ) u_tmr_staging (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (staging_update),
      .d_i    (staging_updated),
      .q_o    (staging_q),
      .upset_o(staging_upset)
  );

  bht_tmr_reg #(
      .Width     ($bits(cfg_t)),
      .ResetValue(CfgReset)
  ) u_tmr_active (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (apply),
      .d_i    (staging_q),
      .q_o    (active_q),
      .upset_o(active_upset)
  );

  bht_tmr_reg #(
      .Width(1)
  ) u_tmr_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (align_reg_locked_i),
      .d_i    (pending_held),
      .q_o    (pending_q),
      .upset_o(pending_upset)
  );

  // set given to the units
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      relock_sent_q <= 1'b0;
    end else begin
      relock_sent_q <= reg_align_relock_o;
    end
  end

  assign staging_next = staging_update ? staging_updated : staging_q;
  assign active_next  = apply ? staging_q : active_q;
  assign pending_next = align_reg_locked_i ? pending_held : pending_q;

  // The set is chosen one cycle early, so that reg_cfg_o leaves a flop. The
  // timer unlocks two cycles after the re-lock pulse, which is known here. A
  // lock cannot be seen ahead, so the first locked cycle gets the active set,
  // which is harmless because no period starts in that cycle.
  assign locked_next  = align_reg_locked_i & ~relock_sent_q;

  // No reset here, because a bit that resets to one would leave its flop through
  // an inverter. The copy is loaded every cycle and holds CfgReset from the
  // first clock edge in reset.
  always_ff @(posedge clk_i) begin
    cfg_q <= (locked_next && pending_next) ? staging_next : active_next;
  end

  assign reg_cfg_o = cfg_q;

  // disagreement of any copies, registered once like every other unit's
  logic upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= 1'b0;
    end else begin
      upset_q <= request_upset | hold_upset | hold_full_upset | scrub_upset | staging_upset |
          active_upset | pending_upset;
    end
  end

  // status
  logic [EventIdWidth-1:0] event_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_id_q <= '0;
    end else if (align_reg_desc_valid_i) begin
      event_id_q <= align_reg_desc_i.event_id;
    end
  end

  // read data
  logic [31:0] read_word;
  logic [WordWidth-1:0] lut_rdata;
  logic [CounterWidth-1:0] count;
  logic [31:0] table_error;

  assign lut_rdata = geom_reg_lut_rdata_i[read_pair_q];

  // The read select is taken from the setup phase, where PADDR already holds
  // the address of the access phase. This takes the address decode off the
  // combinational path from PADDR to PRDATA.
  typedef struct packed {
    logic id;
    logic build;
    logic status;
    logic scrub;
    logic table_error;
    logic stage;
    logic active;
    logic count;
    logic lut;
    logic high;
    logic [StageIndexWidth-1:0] stage_index;
    logic [CountAddrWidth-1:0] count_addr;
  } read_select_t;

  read_select_t read_select_q;

  always_ff @(posedge clk_i) begin
    if (psel_i && !penable_i) begin
      read_select_q <= '{
          id: hit_id,
          build: hit_build,
          status: hit_status,
          scrub: hit_scrub,
          table_error: hit_table_error,
          stage: hit_stage,
          active: hit_active,
          count: hit_count,
          lut: hit_lut,
          high: lut_high,
          stage_index: stage_index,
          count_addr: paddr_i[11:2]
      };
    end
  end

  bht_regfile_counters #(
      .Links  (Links),
      .Pairs  (Pairs),
      .Sectors(Sectors),
      .Pipes  (Pipes)
  ) u_counters (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clear_i               (clear),
      .align_reg_count_i     (align_reg_count_i),
      .geom_reg_bend_drop_i  (geom_reg_bend_drop_i),
      .dist_reg_trunc_i      (dist_reg_trunc_i),
      .sector_reg_overflow_i (sector_reg_overflow_i),
      .line_reg_reject_i     (line_reg_reject_i),
      .merge_reg_owner_drop_i(merge_reg_owner_drop_i),
      .merge_reg_dup_drop_i  (merge_reg_dup_drop_i),
      .geom_reg_ecc_i        (geom_reg_ecc_i),
      .reset_reg_upset_i     (reset_reg_upset_i),
      .align_reg_upset_i     (align_reg_upset_i),
      .sched_reg_upset_i     (sched_reg_upset_i),
      .geom_reg_upset_i      (geom_reg_upset_i),
      .dist_reg_upset_i      (dist_reg_upset_i),
      .regfile_upset_i       (upset_q),
      .read_addr_i           (read_select_q.count_addr),
      .count_o               (count),
      .table_error_o         (table_error)
  );

  always_comb begin
    read_word = '0;
    if (read_select_q.id) begin
      read_word = IdValue;
    end else if (read_select_q.build) begin
      read_word = BuildValue;
    end else if (read_select_q.status) begin
      read_word = {event_id_q, 14'b0, pending_q, align_reg_locked_i};
    end else if (read_select_q.scrub) begin
      read_word = 32'(scrub_q);
    end else if (read_select_q.table_error) begin
      read_word = table_error;
    end else if (read_select_q.stage) begin
      read_word = stage_read(staging_q, read_select_q.stage_index);
    end else if (read_select_q.active) begin
      read_word = stage_read(active_q, read_select_q.stage_index);
    end else if (read_select_q.count) begin
      read_word = 32'(count);
    end else if (read_select_q.lut) begin
      read_word = read_select_q.high ? lut_rdata[63:32] : lut_rdata[31:0];
    end
  end

  // Every mapped read returns its window and an unmapped one selects none, so
  // only the table wait and a failed table read gate the data.
  assign prdata_o = (rst_ni && access && !pwrite_i && (!read_select_q.lut || read_ready_q) &&
      !read_fail) ? read_word : '0;

endmodule
