`timescale 1ns / 1ps
module gate_reset_tb;

  parameter int ResetCycles = 8;
  parameter int RunCycles = 400;

  // schedule in cycles, the cycle of the first rising edge being 0
  localparam int UnknownCycles = 2;
  localparam int ResetEnd = UnknownCycles + ResetCycles;

  int cycle;
  int errors;

  function automatic int unknown_bits(logic [65535:0] value);
    int bits = 0;
    for (int i = 0; i < $bits(value); i++) if (value[i] !== 1'b0 && value[i] !== 1'b1) bits++;
    return bits;
  endfunction

  // port declarations, instance, set_inputs, unknown_outputs and report_data_outputs of the unit
  `include "ports.svh"

  // clock from the start, everything else starts unknown
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // reset and inputs, changed on the falling edge
  always @(negedge clk_i) begin
    if (cycle == UnknownCycles) rst_ni <= 1'b0;
    if (cycle == UnknownCycles + ResetCycles / 2) set_inputs(1'b0);
    if (cycle == ResetEnd) rst_ni <= 1'b1;
  end

  // outputs sampled late in every cycle
  always @(negedge clk_i) begin
    #4;
    if (cycle >= ResetEnd && unknown_outputs(1'b0) != 0) begin
      errors++;
      if (errors <= 3) begin
        $display("gate reset: cycle %0d after reset", cycle - ResetEnd);
        void'(unknown_outputs(1'b1));
      end
    end

    cycle++;
    if (cycle == ResetEnd + RunCycles) begin
      report_data_outputs();
      $display("gate reset: %0d cycles after reset, %0d with an unknown control output", RunCycles,
               errors);
      if (errors != 0) $fatal(1, "gate reset: unknown control outputs after reset");
      $display("GATE RESET PASSED");
      $finish;
    end
  end

endmodule
