module bht_event_seq #(
    parameter  int unsigned Steps        = 32,
    parameter  bit          ClearOnFlush = 1'b0,
    localparam int unsigned StepWidth    = $clog2(Steps)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic start_i,
    input logic start_parity_i,

    output logic                 seq_busy_o,
    output logic                 seq_live_o,
    output logic [StepWidth-1:0] seq_step_o,
    output logic                 seq_parity_o,
    output logic                 seq_held_parity_o
);

  logic busy_q;
  logic [StepWidth-1:0] step_q;
  logic parity_q;

  // the start cycle is step 0, before any flop has moved
  assign seq_live_o   = start_i | busy_q;
  assign seq_step_o   = start_i ? '0 : step_q;
  assign seq_parity_o = start_i ? start_parity_i : parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      step_q   <= '0;
      parity_q <= 1'b0;
    end else if (flush_i) begin
      busy_q <= 1'b0;
      // for a unit whose ports show the step and parity between events
      if (ClearOnFlush) begin
        step_q   <= '0;
        parity_q <= 1'b0;
      end
    end else if (seq_live_o) begin
      busy_q   <= seq_step_o != StepWidth'(Steps - 1);
      step_q   <= seq_step_o + 1'b1;
      parity_q <= seq_parity_o;
    end
  end

  assign seq_busy_o        = busy_q;
  assign seq_held_parity_o = parity_q;

endmodule
