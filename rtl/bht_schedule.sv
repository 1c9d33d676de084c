module bht_schedule
  import bht_pkg::*;
#(
  parameter bit EstimatorEnable = 1'b0
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  input  logic        align_sched_period_start_i,
  input  logic        align_sched_flush_i,
  input  logic        align_sched_desc_valid_i,
  input  event_desc_t align_sched_desc_i,
  input  cfg_t        reg_sched_cfg_i,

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
  output event_desc_t sched_egress_desc_o
);

  localparam int unsigned OfsMerge = ofs_merge(EstimatorEnable);
  localparam int unsigned OfsRank = ofs_rank(EstimatorEnable);
  localparam int unsigned OfsEgress = ofs_egress(EstimatorEnable);
  localparam int unsigned MaxOfs = OfsEgress;

  // a ring slot is read up to MaxOfs - 1 cycles after its event starts, so the
  // ring holds every event started in that span
  localparam int unsigned RingWidth = $clog2((MaxOfs - 1) / Period + 1);
  localparam int unsigned RingSize = 2 ** RingWidth;

  typedef struct packed {
    logic live;
    logic [RingWidth-1:0] index;
  } age_t;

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
    OfsLaneFirst, OfsDistIn, OfsFill, OfsScan, OfsAssoc, OfsTrack, OfsMerge, OfsRank, OfsEgress
  };

  logic [RingWidth-1:0] event_count_q;
  age_t [MaxOfs:1] age_q;
  age_t age_in;
  cfg_t [RingSize-1:0] ring_cfg_q;
  event_desc_t [RingSize-1:0] ring_desc_q;
  sched_t [NumUnits-1:0] unit_q;
  cfg_t [NumCfgUnits-1:0] unit_cfg_q;
  event_desc_t unit_assoc_desc_q;
  event_desc_t unit_egress_desc_q;
  age_t desc_age;

  // event numbering
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_count_q <= '0;
    end else if (align_sched_period_start_i) begin
      event_count_q <= event_count_q + 1'b1;
    end
  end

  assign age_in = '{live: align_sched_period_start_i & ~align_sched_flush_i, index: event_count_q};

  // age line, one entry per cycle since each period start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (align_sched_flush_i) begin
      age_q <= '0;
    end else begin
      age_q <= {age_q[MaxOfs-1:1], age_in};
    end
  end

  // per-event configuration and descriptor
  always_ff @(posedge clk_i) begin
    if (age_in.live) begin
      ring_cfg_q[age_in.index] <= reg_sched_cfg_i;
    end
  end

  assign desc_age = age_q[OfsDesc];

  always_ff @(posedge clk_i) begin
    if (align_sched_desc_valid_i && desc_age.live) begin
      ring_desc_q[desc_age.index] <= align_sched_desc_i;
    end
  end

  // unit starts, registered one cycle ahead of each offset
  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit
    age_t due;
    assign due = age_q[UnitOffset[unit]-1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unit_q[unit] <= '0;
      end else if (align_sched_flush_i) begin
        unit_q[unit] <= '0;
      end else begin
        unit_q[unit] <= '{start: due.live, index: due.index[SchedIndexWidth-1:0]};
      end
    end

    if (unit < NumCfgUnits) begin : g_cfg
      always_ff @(posedge clk_i) begin
        if (due.live) begin
          unit_cfg_q[unit] <= ring_cfg_q[due.index];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (age_q[OfsAssoc-1].live) begin
      unit_assoc_desc_q <= ring_desc_q[age_q[OfsAssoc-1].index];
    end
    if (age_q[OfsEgress-1].live) begin
      unit_egress_desc_q <= ring_desc_q[age_q[OfsEgress-1].index];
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

endmodule
