// the assertions sample the reset that the unit uses asynchronously
// verilator lint_off SYNCASYNCNET
module bht_schedule_chk
  import bht_pkg::*;
#(
    parameter bit EstimatorEnable = 1'b0,
    localparam int unsigned MaxOfs = ofs_egress(EstimatorEnable),
    localparam int unsigned Slots = (MaxOfs - 1) / Period + 1,
    localparam int unsigned PhaseWidth = $clog2(Period + 2),
    localparam int unsigned NumberWidth = SchedIndexWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic align_sched_period_start_i,
    input logic align_sched_flush_i,
    input logic [PhaseWidth-1:0] phase_q,
    input logic [Slots-1:0] live_q,
    input logic [NumberWidth-1:0] event_count_q,
    input sched_t sched_geom_o,
    input sched_t sched_dist_in_o,
    input sched_t sched_fill_o,
    input sched_t sched_scan_o,
    input sched_t sched_assoc_o,
    input sched_t sched_track_o,
    input sched_t sched_merge_o,
    input sched_t sched_rank_o,
    input sched_t sched_egress_o,
    input logic geom_sched_table_drop_i,
    input logic sched_egress_table_error_o
);

  localparam int unsigned NumUnits = 9;

  localparam int unsigned UnitOffset[NumUnits] = '{
      OfsLaneFirst,
      OfsDistIn,
      OfsFill,
      OfsScan,
      OfsAssoc,
      OfsTrack,
      ofs_merge(EstimatorEnable),
      ofs_rank(EstimatorEnable),
      ofs_egress(EstimatorEnable)
  };

  sched_t [NumUnits-1:0] unit_start;

  assign unit_start = {
    sched_egress_o,
    sched_rank_o,
    sched_merge_o,
    sched_track_o,
    sched_assoc_o,
    sched_scan_o,
    sched_fill_o,
    sched_dist_in_o,
    sched_geom_o
  };

  // period starts k cycles back with no flush since, and their event numbers
  logic [NumberWidth-1:0] number_q;
  logic [MaxOfs:1] due_q;
  logic [MaxOfs:1][NumberWidth-1:0] due_number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      number_q <= '0;
    end else if (align_sched_period_start_i) begin
      number_q <= number_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= '0;
    end else if (align_sched_flush_i) begin
      due_q <= '0;
    end else begin
      due_q <= {due_q[MaxOfs-1:1], align_sched_period_start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    due_number_q <= {due_number_q[MaxOfs-1:1], number_q};
  end

  // every unit starts exactly its offset after the period start, with that event's index
  for (genvar unit = 0; unit < NumUnits; unit++) begin : g_unit
    unit_start_at_offset :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unit_start[unit].start == due_q[UnitOffset[unit]]);

    unit_index_of_event :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !unit_start[unit].start || unit_start[unit].index == due_number_q[UnitOffset[unit]][1:0]);
  end

  // period starts come at least a period apart, which the event timer ensures
  period_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(align_sched_period_start_i && |due_q[Period-1:1]));

  for (genvar ofs = 1; ofs < MaxOfs; ofs++) begin : g_spacing
    localparam int unsigned Last = (ofs + Period - 1 < MaxOfs) ? ofs + Period - 1 : MaxOfs;

    due_spacing :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(due_q[ofs] && |due_q[Last:ofs+1]));
  end

  // the newest event carries the last number, and each event the number after the one before
  for (genvar ofs = 1; ofs <= MaxOfs; ofs++) begin : g_newest
    logic newest;

    if (ofs == 1) begin : g_first
      assign newest = due_q[ofs];
    end else begin : g_later
      assign newest = due_q[ofs] && !(|due_q[ofs-1:1]);
    end

    newest_number :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !newest || due_number_q[ofs] + 1'b1 == number_q);
  end

  for (genvar ofs = 1; ofs + Period <= MaxOfs; ofs++) begin : g_order
    localparam int unsigned Last = (ofs + 2 * Period - 1 < MaxOfs) ? ofs + 2 * Period - 1 : MaxOfs;

    logic [Last:ofs+Period] consecutive;

    for (genvar older = ofs + Period; older <= Last; older++) begin : g_older
      assign consecutive[older] = !due_q[older] || due_number_q[ofs] == due_number_q[older] + 1'b1;
    end

    due_numbers_consecutive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !due_q[ofs] || &consecutive);
  end

  // the slots hold exactly the live period starts, which makes the proof inductive
  event_numbers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_count_q == number_q);

  for (genvar ofs = 1; ofs <= MaxOfs; ofs++) begin : g_slot
    localparam int unsigned Slot = (ofs - 1) / Period;
    localparam int unsigned Phase = ofs - Slot * Period;

    slot_matches_starts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        due_q[ofs] == (live_q[Slot] && 32'(phase_q) == Phase) &&
        (!due_q[ofs] || due_number_q[ofs] == number_q - NumberWidth'(Slot + 1)));
  end

  // the next period start comes exactly one period after the newest live one
  start_at_period_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(align_sched_period_start_i && !align_sched_flush_i && |live_q &&
        32'(phase_q) != Period));

  no_live_slot_past_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|live_q && 32'(phase_q) > Period));

  // Table drops by event age, set in the Period cycles from the intake start.
  // The latency proof ties the drops low and leaves this model out, because its
  // line would need its own lemmas there.
`ifndef FORMAL
  localparam int unsigned DropFirst = OfsDistIn;
  localparam int unsigned DropLast = OfsDistIn + Period - 1;
  localparam int unsigned EgressOffset = ofs_egress(EstimatorEnable);

  logic [MaxOfs:1] drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else if (align_sched_flush_i) begin
      drop_q <= '0;
    end else begin
      for (int ofs = 2; ofs <= MaxOfs; ofs++) begin
        drop_q[ofs] <= drop_q[ofs-1] ||
            (geom_sched_table_drop_i && due_q[ofs-1] && ofs - 1 >= DropFirst && ofs - 1 <= DropLast);
      end
      drop_q[1] <= 1'b0;
    end
  end

  table_error_of_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sched_egress_o.start || sched_egress_table_error_o == drop_q[EgressOffset]);
`endif

endmodule
// verilator lint_on SYNCASYNCNET

bind bht_schedule bht_schedule_chk #(
    .EstimatorEnable(EstimatorEnable)
) u_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .align_sched_period_start_i(align_sched_period_start_i),
    .align_sched_flush_i       (align_sched_flush_i),
    .phase_q                   (phase_q),
    .live_q                    (live_q),
    .event_count_q             (event_count_q),
    .sched_geom_o              (sched_geom_o),
    .sched_dist_in_o           (sched_dist_in_o),
    .sched_fill_o              (sched_fill_o),
    .sched_scan_o              (sched_scan_o),
    .geom_sched_table_drop_i   (geom_sched_table_drop_i),
    .sched_egress_table_error_o(sched_egress_table_error_o),
    .sched_assoc_o             (sched_assoc_o),
    .sched_track_o             (sched_track_o),
    .sched_merge_o             (sched_merge_o),
    .sched_rank_o              (sched_rank_o),
    .sched_egress_o            (sched_egress_o)
);
