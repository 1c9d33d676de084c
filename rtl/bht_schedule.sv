module bht_schedule
  import bht_pkg::*;
#(
    parameter bit EstimatorEnable = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        align_sched_period_start_i,
    input logic        align_sched_flush_i,
    input logic        align_sched_desc_valid_i,
    input event_desc_t align_sched_desc_i,
    input cfg_t        reg_sched_cfg_i,
    input logic        geom_sched_table_drop_i,

    output sched_t      sched_geom_o,
    output cfg_t        sched_geom_cfg_o,
    output sched_t      sched_dist_in_o,
    output cfg_t        sched_dist_in_cfg_o,
    output sched_t      sched_fill_o,
    output cfg_t        sched_fill_cfg_o,
    output sched_t      sched_scan_o,
    output cfg_t        sched_scan_cfg_o,
    output sched_t      sched_assoc_o,
    output cfg_t        sched_assoc_cfg_o,
    output event_desc_t sched_assoc_desc_o,
    output sched_t      sched_track_o,
    output cfg_t        sched_track_cfg_o,
    output sched_t      sched_merge_o,
    output cfg_t        sched_merge_cfg_o,
    output sched_t      sched_rank_o,
    output cfg_t        sched_rank_cfg_o,
    output sched_t      sched_egress_o,
    output event_desc_t sched_egress_desc_o,
    output logic        sched_egress_table_error_o,
    output logic        sched_reg_upset_o
);

  localparam int unsigned OfsMerge = ofs_merge(EstimatorEnable);
  localparam int unsigned OfsRank = ofs_rank(EstimatorEnable);
  localparam int unsigned OfsEgress = ofs_egress(EstimatorEnable);
  localparam int unsigned MaxOfs = OfsEgress;

  // Events in flight start exactly one period apart, so an event is known by its
  // slot (periods since its start) and the phase of the newest event. A unit due
  // at age A reads slot (A - 1) / Period when the phase is the rest.
  function automatic int unsigned slot_of(int unsigned age);
    return (age - 1) / Period;
  endfunction

  function automatic int unsigned phase_of(int unsigned age);
    return age - slot_of(age) * Period;
  endfunction

  localparam int unsigned Slots = slot_of(MaxOfs) + 1;
  localparam int unsigned PhaseWidth = $clog2(Period + 2);
  localparam logic [PhaseWidth-1:0] PhaseIdle = PhaseWidth'(Period + 1);

  // units with a configuration copy come first
  typedef enum int unsigned {
    UnitGeom,
    UnitDistIn,
    UnitFill,
    UnitScan,
    UnitAssoc,
    UnitTrack,
    UnitMerge,
    UnitRank,
    UnitEgress,
    NumUnits
  } unit_e;

  localparam int unsigned NumCfgUnits = UnitEgress;

  localparam int unsigned UnitOffset[NumUnits] = '{
      OfsLaneFirst,
      OfsDistIn,
      OfsFill,
      OfsScan,
      OfsAssoc,
      OfsTrack,
      OfsMerge,
      OfsRank,
      OfsEgress
  };

  // fields that each unit reads
  function automatic cfg_t unit_fields(int unsigned unit);
    cfg_t fields;
    fields = '0;
    case (unit)
      UnitGeom: begin
        fields.bend_tol = '1;
      end
      UnitDistIn, UnitMerge: begin
        fields.phi_boundary = '1;
        fields.phi_margin   = '1;
        fields.eta_boundary = '1;
        fields.eta_margin   = '1;
        if (unit == UnitDistIn) fields.phi_origin = '1;
      end
      UnitFill, UnitAssoc: begin
        fields.k_field = '1;
      end
      UnitScan: begin
        fields.peak_threshold = '1;
      end
      UnitTrack: begin
        fields.min_layers = '1;
        fields.phi_origin = '1;
        if (EstimatorEnable) begin
          fields.residual_cut = '1;
          fields.chi2_cut = '1;
          fields.qpt_gain = '1;
        end
      end
      UnitRank: begin
        fields.vertex_window = '1;
        fields.vertex_weight = '1;
      end
      default: ;
    endcase
    return fields;
  endfunction

  // a slot keeps the fields of the units that load from it or from a later slot
  function automatic cfg_t slot_fields(int unsigned slot);
    cfg_t fields;
    fields = '0;
    for (int unsigned unit = 0; unit < NumCfgUnits; unit++) begin
      if (slot_of(UnitOffset[unit] - 1) >= slot) fields |= unit_fields(unit);
    end
    return fields;
  endfunction

  localparam int unsigned CfgSlots = slot_of(OfsRank - 1) + 1;

  // the descriptor arrives in the slot that its event enters at that edge
  localparam int unsigned DescFirst = OfsDesc / Period;
  localparam int unsigned DescLast = slot_of(OfsEgress - 1);

  if (OfsDesc >= OfsAssoc - 1) begin : g_desc_check
    $error("bht_schedule: the descriptor must arrive before association starts");
  end

  // Table drops of an event arrive in the Period cycles from its intake
  // start, which span its slot DropFirst from phase DropPhase on and the
  // start of the next slot.
  localparam int unsigned DropFirst = slot_of(OfsDistIn);
  localparam int unsigned DropPhase = phase_of(OfsDistIn);

  if (DropFirst + 1 > DescLast) begin : g_drop_check
    $error("bht_schedule: the table drops must end before egress");
  end

  logic advance;
  logic [SchedIndexWidth-1:0] event_count_q;
  logic [PhaseWidth-1:0] phase_q;
  logic [PhaseWidth-1:0] phase_d;
  logic [Slots-1:0] live_q;
  logic [Slots-1:0] live_d;
  logic [DescLast:DropFirst] slot_table_error_q;
  logic [DescLast:DropFirst] slot_table_error_d;
  logic unit_egress_table_error_q;
  cfg_t [CfgSlots-1:0] slot_cfg_q;
  event_desc_t [DescLast:DescFirst] slot_desc_q;
  logic desc_write;
  sched_t [NumUnits-1:0] unit_q;
  cfg_t [NumCfgUnits-1:0] unit_cfg_q;
  event_desc_t unit_assoc_desc_q;
  event_desc_t unit_egress_desc_q;

  assign advance = align_sched_period_start_i & ~align_sched_flush_i;

  // numbering, phase and live slots, in three copies
  logic [2:0] upset;

  bht_tmr_reg #(
      .Width(SchedIndexWidth)
  ) u_tmr_event_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (align_sched_period_start_i),
      .d_i    (event_count_q + 1'b1),
      .q_o    (event_count_q),
      .upset_o(upset[0])
  );

  // phase of the newest event and the live slots; without a next start the
  // phase stops one past the period, where no unit is due
  always_comb begin
    phase_d = phase_q;
    live_d  = live_q;
    if (align_sched_flush_i) begin
      phase_d = PhaseIdle;
      live_d  = '0;
    end else if (advance) begin
      phase_d = PhaseWidth'(1);
      live_d  = {live_q[Slots-2:0], 1'b1};
    end else if (phase_q != PhaseIdle) begin
      phase_d = phase_q + 1'b1;
    end
  end

  bht_tmr_reg #(
      .Width     (PhaseWidth),
      .ResetValue(PhaseIdle)
  ) u_tmr_phase (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (phase_d),
      .q_o    (phase_q),
      .upset_o(upset[1])
  );

  bht_tmr_reg #(
      .Width(Slots)
  ) u_tmr_live (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (live_d),
      .q_o    (live_q),
      .upset_o(upset[2])
  );

  // table error flag by slot, set by a drop in the event's intake window
  always_comb begin
    slot_table_error_d = slot_table_error_q;
    if (geom_sched_table_drop_i && phase_q != PhaseIdle) begin
      if (32'(phase_q) >= DropPhase) begin
        slot_table_error_d[DropFirst] = slot_table_error_q[DropFirst] | live_q[DropFirst];
      end else begin
        slot_table_error_d[DropFirst+1] = slot_table_error_q[DropFirst+1] | live_q[DropFirst+1];
      end
    end
    if (advance) begin
      for (int unsigned slot = DescLast; slot > DropFirst; slot--) begin
        slot_table_error_d[slot] = slot_table_error_d[slot-1];
      end
      slot_table_error_d[DropFirst] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_table_error_q <= '0;
    end else begin
      slot_table_error_q <= slot_table_error_d;
    end
  end

  // configuration by slot, each field only as far as its last user
  always_ff @(posedge clk_i) begin
    if (advance) begin
      slot_cfg_q[0] <= reg_sched_cfg_i & slot_fields(0);
      for (int unsigned slot = 1; slot < CfgSlots; slot++) begin
        slot_cfg_q[slot] <= slot_cfg_q[slot-1] & slot_fields(slot);
      end
    end
  end

  // descriptor by slot, from its arrival to egress
  assign desc_write = align_sched_desc_valid_i && live_q[slot_of(
      OfsDesc
  )] && phase_q == PhaseWidth'(phase_of(
      OfsDesc
  ));

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int unsigned slot = DescFirst + 1; slot <= DescLast; slot++) begin
        slot_desc_q[slot] <= slot_desc_q[slot-1];
      end
    end
    if (desc_write) begin
      slot_desc_q[DescFirst] <= align_sched_desc_i;
    end
  end

  // unit starts, registered one cycle ahead of each offset
  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit
    localparam int unsigned Slot = slot_of(UnitOffset[unit] - 1);
    localparam int unsigned Phase = phase_of(UnitOffset[unit] - 1);

    logic due;
    logic [SchedIndexWidth-1:0] index;

    assign due   = live_q[Slot] && phase_q == PhaseWidth'(Phase);
    assign index = event_count_q - SchedIndexWidth'(Slot + 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unit_q[unit] <= '0;
      end else if (align_sched_flush_i) begin
        unit_q[unit] <= '0;
      end else begin
        unit_q[unit] <= '{start: due, index: index};
      end
    end

    if (unit < NumCfgUnits) begin : g_cfg
      always_ff @(posedge clk_i) begin
        if (due) begin
          unit_cfg_q[unit] <= slot_cfg_q[Slot] & unit_fields(unit);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (g_unit[UnitAssoc].due) begin
      unit_assoc_desc_q <= slot_desc_q[slot_of(OfsAssoc-1)];
    end
    if (g_unit[UnitEgress].due) begin
      unit_egress_desc_q <= slot_desc_q[DescLast];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_egress_table_error_q <= 1'b0;
    end else if (g_unit[UnitEgress].due) begin
      unit_egress_table_error_q <= slot_table_error_q[DescLast];
    end
  end

  // copies that disagree, one flop as in every unit
  logic upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= 1'b0;
    end else begin
      upset_q <= |upset;
    end
  end

  assign sched_geom_o = unit_q[UnitGeom];
  assign sched_geom_cfg_o = unit_cfg_q[UnitGeom];
  assign sched_dist_in_o = unit_q[UnitDistIn];
  assign sched_dist_in_cfg_o = unit_cfg_q[UnitDistIn];
  assign sched_fill_o = unit_q[UnitFill];
  assign sched_fill_cfg_o = unit_cfg_q[UnitFill];
  assign sched_scan_o = unit_q[UnitScan];
  assign sched_scan_cfg_o = unit_cfg_q[UnitScan];
  assign sched_assoc_o = unit_q[UnitAssoc];
  assign sched_assoc_cfg_o = unit_cfg_q[UnitAssoc];
  assign sched_assoc_desc_o = unit_assoc_desc_q;
  assign sched_track_o = unit_q[UnitTrack];
  assign sched_track_cfg_o = unit_cfg_q[UnitTrack];
  assign sched_merge_o = unit_q[UnitMerge];
  assign sched_merge_cfg_o = unit_cfg_q[UnitMerge];
  assign sched_rank_o = unit_q[UnitRank];
  assign sched_rank_cfg_o = unit_cfg_q[UnitRank];
  assign sched_egress_o = unit_q[UnitEgress];
  assign sched_egress_desc_o = unit_egress_desc_q;
  assign sched_egress_table_error_o = unit_egress_table_error_q;
  assign sched_reg_upset_o = upset_q;

endmodule
