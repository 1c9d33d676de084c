module bht_estimator_control
  import bht_pkg::*;
#(
    parameter int unsigned PipeIndex = 0,
    parameter int unsigned Cands = NumCands
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input sched_t sched_track_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the fit fields and the phi origins are used here
    input cfg_t   sched_track_cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic       [1:0]                     line_sector_rd_parity_o,
    output logic       [1:0][CandIndexWidth-1:0] line_sector_rd_cand_o,
    input  candidate_t [1:0]                     read_bin_i,
    output logic                                 read_side_o,

    output logic     [              5:0]                    select_en_o,
    output logic     [ResidualWidth-1:0]                    select_residual_cut_o,
    input  logic     [    NumLayers-1:0]                    select_mask_i,
    input  logic     [    NumLayers-1:0][ResidualWidth-1:0] select_residual_i,
    input  stub_id_t [    NumLayers-1:0]                    select_stub_id_i,

    output logic [9:0] regress_en_o,

    output logic [           6:0]                    grade_en_o,
    output logic [ NumLayers-1:0]                    grade_mask_o,
    output logic [  RowWidth-1:0]                    grade_row_o,
    output logic [  ColWidth-1:0]                    grade_col_o,
    output logic [CountWidth-1:0]                    grade_count_o,
    output logic [ NumLayers-1:0][ResidualWidth-1:0] grade_residual_o,
    output logic [          15:0]                    grade_qpt_gain_o,
    output logic [  PhiWidth-1:0]                    grade_phi_origin_o,
    output logic [          11:0]                    grade_chi2_cut_o,
    input  logic [          11:0]                    grade_chi2_i,

    output logic                          track_fit_o,
    output stub_id_t [     NumLayers-1:0] track_stub_id_o,
    output logic     [ SectorIdWidth-1:0] track_sector_o,
    output logic     [CandIndexWidth-1:0] track_cand_o,
    output logic                          line_reg_reject_o
);

  localparam int unsigned Slots = 2 * Cands;
  localparam int unsigned SlotWidth = $clog2(Slots);

  // pipeline stages, counted from the cycle the candidate is on the read port,
  // which is two cycles after its read is issued
  localparam int unsigned StageCost = 5;
  localparam int unsigned StageSelect = 6;
  localparam int unsigned StageRegress = 16;
  localparam int unsigned StageSaturate = 17;
  localparam int unsigned StageResidual = 18;
  localparam int unsigned StageChi2 = 22;
  localparam int unsigned StageGrade = 23;
  localparam int unsigned StageOut = LatEstimator - 2;

  localparam int unsigned Chi2Width = 12;
  localparam int unsigned GainWidth = 16;

  if (StageOut != StageGrade) begin : g_latency_check
    $error("LatEstimator does not match the estimator pipeline");
  end

  typedef struct packed {
    logic valid;
    logic parity;
    logic side;
    logic [CandIndexWidth-1:0] cand;
    logic fit;
    logic reject;
  } ctl_t;

  typedef struct packed {
    logic [2:0] min_layers;
    logic [ResidualWidth-1:0] residual_cut;
    logic [Chi2Width-1:0] chi2_cut;
    logic [GainWidth-1:0] qpt_gain;
    logic [NumPhiSectors-1:0][PhiWidth-1:0] phi_origin;
  } fit_cfg_t;

  typedef struct packed {
    logic [RowWidth-1:0]   row;
    logic [ColWidth-1:0]   col;
    logic [CountWidth-1:0] count;
  } bin_info_t;

  // read sequencer
  logic read_live;
  logic [SlotWidth-1:0] read_slot;
  logic read_parity;
  ctl_t issue;
  ctl_t issue_q;
  fit_cfg_t [1:0] cfg_q;

  // control and carried fields
  ctl_t [StageOut:0] ctl_q;
  logic [StageOut:0] stage_valid;
  // verilator lint_off UNUSEDSIGNAL
  // the peak mask is not used by the fit
  candidate_t bin_rd;
  // verilator lint_on UNUSEDSIGNAL
  logic [2:0] select_layers;
  logic reject_count;
  logic reject_chi2;
  bin_info_t [StageRegress:1] bin_q;
  logic [StageRegress:StageSelect+1][NumLayers-1:0] mask_q;
  logic [StageResidual-1:StageSelect+1][NumLayers-1:0][ResidualWidth-1:0] residual_q;
  stub_id_t [StageGrade:StageSelect+1][NumLayers-1:0] stub_id_q;

  // read sequencer, candidate i of side j at start + 2i + j
  // busy and the held parity are not used, the control pipeline carries the parity
  // verilator lint_off PINCONNECTEMPTY
  bht_event_seq #(
      .Steps(Slots)
  ) u_read_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .start_i          (sched_track_i.start),
      .start_parity_i   (sched_track_i.index[0]),
      .seq_busy_o       (),
      .seq_live_o       (read_live),
      .seq_step_o       (read_slot),
      .seq_parity_o     (read_parity),
      .seq_held_parity_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign issue = '{
          valid: read_live && !flush_i,
          parity: read_parity,
          side: read_slot[0],
          cand: CandIndexWidth'(read_slot[SlotWidth-1:1]),
          fit: 1'b0,
          reject: 1'b0
      };

  // The read address leaves from a flop, so candidate i of side j is read at
  // start + 2i + j + 1. The grade register drives the outputs to keep the latency.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else if (flush_i) begin
      issue_q <= '0;
    end else begin
      issue_q <= issue;
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_read
    assign line_sector_rd_parity_o[side] = issue_q.parity;
    assign line_sector_rd_cand_o[side]   = issue_q.cand;
  end

  // the stubs are steered by copies of the side flop in the selection
  assign read_side_o = issue_q.side;

  // the tail of one event overlaps the start of the next, so the fields are kept per parity
  always_ff @(posedge clk_i) begin
    if (sched_track_i.start) begin
      cfg_q[sched_track_i.index[0]] <= '{
          min_layers: sched_track_cfg_i.min_layers,
          residual_cut: sched_track_cfg_i.residual_cut,
          chi2_cut: sched_track_cfg_i.chi2_cut,
          qpt_gain: sched_track_cfg_i.qpt_gain,
          phi_origin: sched_track_cfg_i.phi_origin
      };
    end
  end

  // side select of the read bin
  assign bin_rd = read_bin_i[ctl_q[0].side];

  // control pipeline
  assign select_layers = popcount7(select_mask_i);
  assign reject_count = select_layers < 3'd2
      || select_layers < cfg_q[ctl_q[StageSelect].parity].min_layers;
  assign reject_chi2 = grade_chi2_i > grade_chi2_cut_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else if (flush_i) begin
      ctl_q <= '0;
    end else begin
      ctl_q[0] <= issue_q;
      for (int stage = 1; stage <= StageOut; stage++) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
      ctl_q[1].fit <= ctl_q[0].valid && bin_rd.valid;
      if (ctl_q[StageSelect].fit && reject_count) begin
        ctl_q[StageSelect+1].fit    <= 1'b0;
        ctl_q[StageSelect+1].reject <= 1'b1;
      end
      if (ctl_q[StageChi2].fit && reject_chi2) begin
        ctl_q[StageChi2+1].fit    <= 1'b0;
        ctl_q[StageChi2+1].reject <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int stage = 0; stage <= StageOut; stage++) begin
      stage_valid[stage] = ctl_q[stage].valid;
    end
  end

  // stage enables of the selection, the regression and the back end
  assign select_en_o = stage_valid[StageSelect-1:0];
  assign regress_en_o = stage_valid[StageRegress-1:StageSelect];
  assign grade_en_o = stage_valid[StageChi2:StageRegress];

  assign select_residual_cut_o = cfg_q[ctl_q[StageCost-1].parity].residual_cut;

  // carried fields
  always_ff @(posedge clk_i) begin
    if (stage_valid[0]) begin
      bin_q[1] <= '{row: bin_rd.row, col: bin_rd.col, count: bin_rd.count};
    end
    for (int stage = 2; stage <= StageRegress; stage++) begin
      if (stage_valid[stage-1]) bin_q[stage] <= bin_q[stage-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid[StageSelect]) begin
      mask_q[StageSelect+1]     <= select_mask_i;
      residual_q[StageSelect+1] <= select_residual_i;
      stub_id_q[StageSelect+1]  <= select_stub_id_i;
    end
    for (int stage = StageSelect + 2; stage <= StageRegress; stage++) begin
      if (stage_valid[stage-1]) mask_q[stage] <= mask_q[stage-1];
    end
    for (int stage = StageSelect + 2; stage < StageResidual; stage++) begin
      if (stage_valid[stage-1]) residual_q[stage] <= residual_q[stage-1];
    end
    for (int stage = StageSelect + 2; stage <= StageGrade; stage++) begin
      if (stage_valid[stage-1]) stub_id_q[stage] <= stub_id_q[stage-1];
    end
  end

  // fields of the back end
  assign grade_mask_o = mask_q[StageRegress];
  assign grade_row_o = bin_q[StageRegress].row;
  assign grade_col_o = bin_q[StageRegress].col;
  assign grade_count_o = bin_q[StageRegress].count;
  assign grade_residual_o = residual_q[StageSaturate];
  assign grade_qpt_gain_o = cfg_q[ctl_q[StageRegress].parity].qpt_gain;
  assign grade_phi_origin_o =
      cfg_q[ctl_q[StageRegress].parity].phi_origin[ctl_q[StageRegress].side];
  assign grade_chi2_cut_o = cfg_q[ctl_q[StageChi2].parity].chi2_cut;

  // output slot
  assign track_fit_o = ctl_q[StageOut].fit;
  assign track_stub_id_o = stub_id_q[StageOut];
  assign track_sector_o = 3'(2 * PipeIndex) + 3'(ctl_q[StageOut].side);
  assign track_cand_o = ctl_q[StageOut].cand;
  assign line_reg_reject_o = ctl_q[StageOut].reject;

endmodule
