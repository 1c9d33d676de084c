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
    // verilator lint_off UNUSEDSIGNAL
    input  logic      [Pairs-1:0]                geom_reg_lut_error_i,
    input  geom_ecc_t [Pairs-1:0]                geom_reg_ecc_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                 reg_geom_scrub_o,

    // verilator lint_off UNUSEDSIGNAL
    input logic             reset_reg_upset_i,
    input logic             align_reg_upset_i,
    input logic             sched_reg_upset_i,
    input logic [Pairs-1:0] geom_reg_upset_i,
    input logic             dist_reg_upset_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned WordAddrWidth = 14;
  localparam int unsigned PairWidth = 5;
  localparam int unsigned PairIndexWidth = $clog2(Pairs);
  localparam int unsigned EntryWidth = LutIndexWidth;
  localparam int unsigned LinkIndexWidth = 5;
  localparam int unsigned KindIndexWidth = 3;
  localparam int unsigned SectorIndexWidth = 3;
  localparam int unsigned StageIndexWidth = 4;
  localparam int unsigned IncWidth = 4;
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

  function automatic logic [CounterWidth-1:0] saturate(logic [CounterWidth-1:0] count,
                                                       logic [IncWidth-1:0] inc);
    logic [CounterWidth:0] sum;
    sum = {1'b0, count} + (CounterWidth + 1)'(inc);
    return sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
  endfunction

  // address decode
  logic [WordAddrWidth-1:0] word_addr;
  logic [WordAddrWidth-1:0] lut_offset;
  logic [PairWidth-1:0] lut_pair;
  logic [EntryWidth-1:0] lut_entry;
  logic lut_high;
  logic [LinkIndexWidth-1:0] link_index;
  logic [KindIndexWidth-1:0] kind_index;
  logic [SectorIndexWidth-1:0] sector_index;
  logic [StageIndexWidth-1:0] stage_index;

  assign word_addr = paddr_i[15:2];
  assign lut_offset = word_addr - AddrLutBase[15:2];
  assign lut_pair = lut_offset[13:9];
  assign lut_entry = lut_offset[8:1];
  assign lut_high = lut_offset[0];
  assign link_index = paddr_i[9:5];
  assign kind_index = paddr_i[4:2];
  assign sector_index = paddr_i[4:2];
  assign stage_index = paddr_i[5:2];

  logic hit_id;
  logic hit_build;
  logic hit_ctrl;
  logic hit_status;
  logic hit_stage;
  logic hit_active;
  logic hit_link_count;
  logic hit_trunc_count;
  logic hit_overflow_count;
  logic hit_bend_count;
  logic hit_reject_count;
  logic hit_owner_count;
  logic hit_dup_count;
  logic hit_event_count;
  logic hit_resync_count;
  logic hit_lock_count;
  logic hit_lut;
  logic mapped;
  logic writable;

  assign hit_id = word_addr == AddrId[15:2];
  assign hit_build = word_addr == AddrBuild[15:2];
  assign hit_ctrl = word_addr == AddrCtrl[15:2];
  assign hit_status = word_addr == AddrStatus[15:2];
  assign hit_stage = paddr_i[15:6] == AddrStageBase[15:6];
  assign hit_active = paddr_i[15:6] == AddrActiveBase[15:6];
  assign hit_link_count = paddr_i[15:10] == AddrLinkCountBase[15:10] &&
      int'(link_index) < Links && int'(kind_index) < NumErrorKinds;
  assign hit_trunc_count = paddr_i[15:5] == AddrTruncCountBase[15:5];
  assign hit_overflow_count = paddr_i[15:5] == AddrOverflowCountBase[15:5];
  assign hit_bend_count = word_addr == AddrBendDropCount[15:2];
  assign hit_reject_count = word_addr == AddrFitRejectCount[15:2];
  assign hit_owner_count = word_addr == AddrOwnerDropCount[15:2];
  assign hit_dup_count = word_addr == AddrDupDropCount[15:2];
  assign hit_event_count = word_addr == AddrEventCount[15:2];
  assign hit_resync_count = word_addr == AddrResyncCount[15:2];
  assign hit_lock_count = word_addr == AddrLockCount[15:2];
  assign hit_lut = paddr_i >= AddrLutBase && int'(lut_pair) < Pairs;

  assign mapped = hit_id | hit_build | hit_ctrl | hit_status | hit_stage | hit_active |
      hit_link_count | hit_trunc_count | hit_overflow_count | hit_bend_count |
      hit_reject_count | hit_owner_count | hit_dup_count | hit_event_count | hit_resync_count |
      hit_lock_count | hit_lut;
  assign writable = hit_ctrl | hit_stage | hit_lut;

  // access phase
  logic access;
  logic error;
  logic table_op;
  logic table_start;
  logic table_done;
  logic done;
  logic write_done;

  lut_req_t lut_req_q;
  logic [PairIndexWidth-1:0] req_pair_q;
  logic req_high_q;
  logic read_ready_q;
  logic [31:0] hold_q;

  assign access = psel_i & penable_i;
  assign error = ~mapped | (pwrite_i & (~writable | pstrb_i != 4'b1111));

  // a low-word table write only fills the holding register
  assign table_op = hit_lut & ~error & ~(pwrite_i & ~lut_high);
  assign table_start = access & table_op & ~lut_req_q.req & ~read_ready_q;
  assign table_done = lut_req_q.req & geom_reg_lut_ack_i[req_pair_q];

  // the synchronized reset gates the response, so the first cycle out of reset completes
  assign done = rst_ni & access & (~table_op | (table_done & lut_req_q.write) | read_ready_q);
  assign write_done = done & pwrite_i & ~error;

  assign pready_o = done;
  assign pslverr_o = done & error;

  // table requests, held until the pair acknowledges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lut_req_q <= '0;
    end else if (table_done) begin
      lut_req_q <= '0;
    end else if (table_start) begin
      lut_req_q <= '{
          req: 1'b1,
          write: pwrite_i,
          pair: LutPairWidth'(lut_pair),
          index: lut_entry,
          wcode: {ecc_check({pwdata_i, hold_q}), pwdata_i, hold_q}
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_start) begin
      req_pair_q <= PairIndexWidth'(lut_pair);
      req_high_q <= lut_high;
    end
  end

  // read data arrive one cycle after the acknowledge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ready_q <= 1'b0;
    end else begin
      read_ready_q <= table_done & ~lut_req_q.write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (write_done && hit_lut && !lut_high) begin
      hold_q <= pwdata_i;
    end
  end

  assign reg_geom_lut_o   = lut_req_q;
  assign reg_geom_scrub_o = 1'b0;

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

  // staging and active sets
  cfg_t staging_q;
  cfg_t active_q;
  cfg_t cfg_q;
  logic pending_q;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= CfgReset;
    end else if (staging_update) begin
      staging_q <= staging_updated;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= CfgReset;
    end else if (apply) begin
      active_q <= staging_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (align_reg_locked_i) begin
      pending_q <= pending_held;
    end
  end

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

  // status
  logic [EventIdWidth-1:0] event_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_id_q <= '0;
    end else if (align_reg_desc_valid_i) begin
      event_id_q <= align_reg_desc_i.event_id;
    end
  end

  // counters
  logic [Links-1:0][NumErrorKinds-1:0][CounterWidth-1:0] link_count_q;
  logic [Sectors-1:0][CounterWidth-1:0] trunc_count_q;
  logic [Sectors-1:0][CounterWidth-1:0] overflow_count_q;
  logic [CounterWidth-1:0] bend_count_q;
  logic [CounterWidth-1:0] reject_count_q;
  logic [CounterWidth-1:0] owner_count_q;
  logic [CounterWidth-1:0] dup_count_q;
  logic [CounterWidth-1:0] event_count_q;
  logic [CounterWidth-1:0] resync_count_q;
  logic [CounterWidth-1:0] lock_count_q;
  logic [IncWidth-1:0] bend_inc;
  logic [IncWidth-1:0] reject_inc;

  always_comb begin
    bend_inc = '0;
    for (int pair = 0; pair < Pairs; pair++) begin
      bend_inc = bend_inc + IncWidth'(geom_reg_bend_drop_i[pair]);
    end
    reject_inc = '0;
    for (int pipe = 0; pipe < Pipes; pipe++) begin
      reject_inc = reject_inc + IncWidth'(line_reg_reject_i[pipe]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_count_q <= '0;
      trunc_count_q <= '0;
      overflow_count_q <= '0;
      bend_count_q <= '0;
      reject_count_q <= '0;
      owner_count_q <= '0;
      dup_count_q <= '0;
      event_count_q <= '0;
      resync_count_q <= '0;
      lock_count_q <= '0;
    end else if (clear) begin
      link_count_q <= '0;
      trunc_count_q <= '0;
      overflow_count_q <= '0;
      bend_count_q <= '0;
      reject_count_q <= '0;
      owner_count_q <= '0;
      dup_count_q <= '0;
      event_count_q <= '0;
      resync_count_q <= '0;
      lock_count_q <= '0;
    end else begin
      for (int link = 0; link < Links; link++) begin
        for (int kind = 0; kind < NumErrorKinds; kind++) begin
          link_count_q[link][kind] <= saturate(link_count_q[link][kind],
                                               IncWidth'(align_reg_count_i.link_error[link][kind]));
        end
      end
      for (int sector = 0; sector < Sectors; sector++) begin
        trunc_count_q[sector] <= saturate(trunc_count_q[sector], dist_reg_trunc_i[sector]);
        overflow_count_q[sector] <= saturate(
            overflow_count_q[sector], IncWidth'(sector_reg_overflow_i[sector])
        );
      end
      bend_count_q   <= saturate(bend_count_q, bend_inc);
      reject_count_q <= saturate(reject_count_q, reject_inc);
      owner_count_q  <= saturate(owner_count_q, IncWidth'(merge_reg_owner_drop_i));
      dup_count_q    <= saturate(dup_count_q, IncWidth'(merge_reg_dup_drop_i));
      event_count_q  <= saturate(event_count_q, IncWidth'(align_reg_count_i.event_done));
      resync_count_q <= saturate(resync_count_q, IncWidth'(align_reg_count_i.resync));
      lock_count_q   <= saturate(lock_count_q, IncWidth'(align_reg_count_i.lock));
    end
  end

  // read data
  logic [31:0] read_word;
  logic [WordWidth-1:0] lut_rdata;

  assign lut_rdata = geom_reg_lut_rdata_i[req_pair_q];

  // The read select is taken from the setup phase, where PADDR already holds
  // the address of the access phase. This takes the address decode off the
  // combinational path from PADDR to PRDATA.
  typedef struct packed {
    logic id;
    logic build;
    logic status;
    logic stage;
    logic active;
    logic link_count;
    logic trunc_count;
    logic overflow_count;
    logic bend_count;
    logic reject_count;
    logic owner_count;
    logic dup_count;
    logic event_count;
    logic resync_count;
    logic lock_count;
    logic lut;
    logic [LinkIndexWidth-1:0] link;
    logic [KindIndexWidth-1:0] kind;
    logic [SectorIndexWidth-1:0] sector;
    logic [StageIndexWidth-1:0] stage_index;
  } read_select_t;

  read_select_t read_select_q;

  always_ff @(posedge clk_i) begin
    if (psel_i && !penable_i) begin
      read_select_q <= '{
          id: hit_id,
          build: hit_build,
          status: hit_status,
          stage: hit_stage,
          active: hit_active,
          link_count: hit_link_count,
          trunc_count: hit_trunc_count,
          overflow_count: hit_overflow_count,
          bend_count: hit_bend_count,
          reject_count: hit_reject_count,
          owner_count: hit_owner_count,
          dup_count: hit_dup_count,
          event_count: hit_event_count,
          resync_count: hit_resync_count,
          lock_count: hit_lock_count,
          lut: hit_lut,
          link: link_index,
          kind: kind_index,
          sector: sector_index,
          stage_index: stage_index
      };
    end
  end

  always_comb begin
    read_word = '0;
    if (read_select_q.id) begin
      read_word = IdValue;
    end else if (read_select_q.build) begin
      read_word = BuildValue;
    end else if (read_select_q.status) begin
      read_word = {event_id_q, 14'b0, pending_q, align_reg_locked_i};
    end else if (read_select_q.stage) begin
      read_word = stage_read(staging_q, read_select_q.stage_index);
    end else if (read_select_q.active) begin
      read_word = stage_read(active_q, read_select_q.stage_index);
    end else if (read_select_q.link_count) begin
      read_word = 32'(link_count_q[read_select_q.link][read_select_q.kind]);
    end else if (read_select_q.trunc_count) begin
      read_word = 32'(trunc_count_q[read_select_q.sector]);
    end else if (read_select_q.overflow_count) begin
      read_word = 32'(overflow_count_q[read_select_q.sector]);
    end else if (read_select_q.bend_count) begin
      read_word = 32'(bend_count_q);
    end else if (read_select_q.reject_count) begin
      read_word = 32'(reject_count_q);
    end else if (read_select_q.owner_count) begin
      read_word = 32'(owner_count_q);
    end else if (read_select_q.dup_count) begin
      read_word = 32'(dup_count_q);
    end else if (read_select_q.event_count) begin
      read_word = 32'(event_count_q);
    end else if (read_select_q.resync_count) begin
      read_word = 32'(resync_count_q);
    end else if (read_select_q.lock_count) begin
      read_word = 32'(lock_count_q);
    end else if (read_select_q.lut) begin
      read_word = req_high_q ? lut_rdata[63:32] : lut_rdata[31:0];
    end
  end

  // Every mapped read returns its window and an unmapped one selects none, so
  // only the table wait gates the data.
  assign prdata_o = (rst_ni && access && !pwrite_i && (!read_select_q.lut || read_ready_q)) ?
      read_word : '0;

endmodule
