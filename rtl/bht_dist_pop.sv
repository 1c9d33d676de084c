module bht_dist_pop
  import bht_pkg::*;
#(
    parameter int unsigned WindowCycles = Period,
    parameter int unsigned FillDelay = OfsFill - OfsDistIn,
    localparam int unsigned NumReads = 2,
    localparam int unsigned PopWidth = $clog2(NumReads + 1),
    localparam int unsigned WindowWidth = $clog2(WindowCycles)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              flush_i,
    input  sched_t                                            sched_dist_in_i,
    input  logic         [ SchedIndexWidth-1:0]               intake_pop_number_s3_i,
    input  dist_entry_t  [      NumSectors-1:0][NumReads-1:0] fifo_pop_head_i,
    input  logic         [      NumSectors-1:0][NumReads-1:0] fifo_pop_head_valid_i,
    input  logic         [      NumSectors-1:0][         1:0] accept_pop_trunc_flag_i,
    output logic         [      NumSectors-1:0][PopWidth-1:0] pop_fifo_count_o,
    output logic                                              pop_fifo_drop_o,
    output logic                                              pop_fifo_keep_o,
    output logic                                              pop_window_open_o,
    output logic         [     WindowWidth-1:0]               pop_window_cycle_o,
    output logic         [ SchedIndexWidth-1:0]               pop_window_index_o,
    output logic         [      NumSectors-1:0]               pop_window_discard_o,
    output logic                                              dist_sector_pop_valid_o,
    output logic         [ SchedIndexWidth-1:0]               dist_sector_pop_index_o,
    output logic         [WindowCycleWidth-1:0]               dist_sector_pop_addr_o,
    output sector_stub_t [      NumSectors-1:0][         1:0] dist_sector_pop_stub_o,
    output logic         [      NumSectors-1:0]               dist_sector_truncated_o
);

  // The pops are decided one cycle ahead of the window that the sectors see,
  // because the pop ports are registered. The decision window therefore opens
  // FillDelay - 1 cycles after the intake start, and not with sched_fill.
  localparam int unsigned StartDelay = FillDelay - 1;

  if (FillDelay < 2) begin : g_delay_check
    $error("bht_dist_pop: FillDelay must be at least 2");
  end

  // window start, a fixed delay after the intake start
  logic [StartDelay:1] start_line_q;
  logic [StartDelay:1][SchedIndexWidth-1:0] index_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_line_q <= '0;
    end else if (flush_i) begin
      start_line_q <= '0;
    end else begin
      start_line_q[1] <= sched_dist_in_i.start;
      for (int stage = 2; stage <= StartDelay; stage++) begin
        start_line_q[stage] <= start_line_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    index_line_q[1] <= sched_dist_in_i.index;
    for (int stage = 2; stage <= StartDelay; stage++) begin
      index_line_q[stage] <= index_line_q[stage-1];
    end
  end

  // fill window
  logic window_start;
  logic window_live;
  logic window_open;
  logic [WindowWidth-1:0] window_cycle;
  logic window_parity;
  logic [SchedIndexWidth-1:0] window_index_q;
  logic [SchedIndexWidth-1:0] window_index;

  assign window_start = start_line_q[StartDelay];

  // the pop address and index show between windows and return to zero on a flush
  // verilator lint_off PINCONNECTEMPTY
  bht_event_seq #(
      .Steps       (WindowCycles),
      .ClearOnFlush(1'b1)
  ) u_window_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .start_i          (window_start),
      .start_parity_i   (index_line_q[StartDelay][0]),
      .seq_busy_o       (),
      .seq_live_o       (window_live),
      .seq_step_o       (window_cycle),
      .seq_parity_o     (window_parity),
      .seq_held_parity_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign window_open  = window_live && !flush_i;
  assign window_index = window_start ? index_line_q[StartDelay] : window_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_index_q <= '0;
    end else if (flush_i) begin
      window_index_q <= '0;
    end else if (window_start) begin
      window_index_q <= index_line_q[StartDelay];
    end
  end

  // Pop decision. Head entries of the window's event are forwarded, those of the
  // two events before it are popped without reaching the sector, and an entry of
  // the next event stops the pops. Only an upset tag puts an earlier event's
  // entry in a window, because the window before drops whatever it leaves.
  logic [NumSectors-1:0][NumReads-1:0] pop;
  logic [NumSectors-1:0][NumReads-1:0] forward;
  logic [NumSectors-1:0][NumReads-1:0] discard;

  for (genvar sector = 0; sector < NumSectors; sector++) begin : g_sector
    always_comb begin
      logic earlier;
      logic [SchedIndexWidth-1:0] distance;
      earlier = window_open;
      for (int read = 0; read < NumReads; read++) begin
        distance = fifo_pop_head_i[sector][read].tag - window_index;
        forward[sector][read] = earlier && fifo_pop_head_valid_i[sector][read] && distance == '0;
        discard[sector][read] = earlier && fifo_pop_head_valid_i[sector][read] &&
            distance[SchedIndexWidth-1];
        pop[sector][read] = forward[sector][read] || discard[sector][read];
        earlier = pop[sector][read];
      end
    end

    always_comb begin
      pop_fifo_count_o[sector] = '0;
      for (int read = 0; read < NumReads; read++) begin
        pop_fifo_count_o[sector] = pop_fifo_count_o[sector] + PopWidth'(pop[sector][read]);
      end
    end

    assign pop_window_discard_o[sector] = |discard[sector];
  end

  // pop ports, a dropped first head lets the second move to port 0
  logic pop_valid_q;
  logic [SchedIndexWidth-1:0] pop_index_q;
  logic [WindowCycleWidth-1:0] pop_addr_q;
  logic [NumSectors-1:0][NumReads-1:0] pop_stub_valid_q;
  logic [NumSectors-1:0] truncated_q;
  dist_entry_t [NumSectors-1:0][NumReads-1:0] pop_entry_d;

  // the tag of a held entry is not forwarded
  // verilator lint_off UNUSEDSIGNAL
  dist_entry_t [NumSectors-1:0][NumReads-1:0] pop_entry_q;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int sector = 0; sector < NumSectors; sector++) begin
      pop_entry_d[sector][0] = discard[sector][0] ? fifo_pop_head_i[sector][1] :
          fifo_pop_head_i[sector][0];
      pop_entry_d[sector][1] = fifo_pop_head_i[sector][1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_valid_q      <= 1'b0;
      pop_index_q      <= '0;
      pop_addr_q       <= '0;
      pop_stub_valid_q <= '0;
      truncated_q      <= '0;
    end else if (flush_i) begin
      pop_valid_q      <= 1'b0;
      pop_index_q      <= '0;
      pop_addr_q       <= '0;
      pop_stub_valid_q <= '0;
      truncated_q      <= '0;
    end else begin
      pop_valid_q <= window_open;
      pop_index_q <= window_index;
      pop_addr_q  <= WindowCycleWidth'(window_cycle);
      for (int sector = 0; sector < NumSectors; sector++) begin
        pop_stub_valid_q[sector][0] <= |forward[sector];
        pop_stub_valid_q[sector][1] <= &forward[sector];
        truncated_q[sector] <= accept_pop_trunc_flag_i[sector][window_parity];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_open) begin
      pop_entry_q <= pop_entry_d;
    end
  end

  for (genvar sector = 0; sector < NumSectors; sector++) begin : g_port
    for (genvar read = 0; read < NumReads; read++) begin : g_read
      assign dist_sector_pop_stub_o[sector][read] = '{
              valid: pop_stub_valid_q[sector][read],
              link: pop_entry_q[sector][read].link,
              index: pop_entry_q[sector][read].index,
              layer: pop_entry_q[sector][read].layer,
              radius: pop_entry_q[sector][read].radius,
              phi: pop_entry_q[sector][read].phi,
              z: pop_entry_q[sector][read].z,
              col_lo: pop_entry_q[sector][read].col_lo,
              col_hi: pop_entry_q[sector][read].col_hi
          };
    end
  end

  assign pop_window_open_o       = window_open;
  assign pop_window_cycle_o      = window_cycle;
  // Whatever the window leaves is dropped, so that no later window waits on it.
  // The copies of the next event are kept, once its intake has begun writing.
  assign pop_fifo_drop_o         = window_open && window_cycle == WindowWidth'(WindowCycles - 1);
  assign pop_fifo_keep_o         = intake_pop_number_s3_i == window_index + 1'b1;

  assign pop_window_index_o      = window_index;
  assign dist_sector_pop_valid_o = pop_valid_q;
  assign dist_sector_pop_index_o = pop_index_q;
  assign dist_sector_pop_addr_o  = pop_addr_q;
  assign dist_sector_truncated_o = truncated_q;

endmodule
