`timescale 1ns / 1ps
module gate_upset_tb;

  int cycle;
  int seed;
  string upset_name;
  string expect_result;

  int unequal_cycles;
  int reference_reports;
  int upset_reports;

  function automatic int unequal_bits(logic [65535:0] reference, logic [65535:0] upset);
    int bits = 0;
    for (int i = 0; i < $bits(reference); i++) if (reference[i] !== upset[i]) bits++;
    return bits;
  endfunction

  // port declarations, the instances u_reference and u_upset, set_inputs, unequal_outputs and
  // report_outputs of the unit
  `include "upset_ports.svh"

  // stimulus and upset cases of the unit: RunCycles, drive, upset_cycle, upset, stimulus_done,
  // compare_skip, upsets_counted and upsets_expected
  `include `GATE_UPSET_UNIT

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // inputs and the upset, changed on the falling edge
  initial begin
    int first;
    if (!$value$plusargs("upset=%s", upset_name)) $fatal(1, "gate upset: no +upset=<case>");
    if (!$value$plusargs("expect=%s", expect_result)) expect_result = "";
    if (expect_result != "equal" && expect_result != "differ")
      $fatal(1, "gate upset: no +expect=equal or +expect=differ");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    first = upset_cycle(upset_name);
    $display("gate upset %s: seed %0d, forced from cycle %0d to %0d", upset_name, seed, first,
             first + 1);

    while (cycle < RunCycles || !stimulus_done()) begin
      @(negedge clk_i);
      drive(cycle);
      if (cycle == first) upset(upset_name, 1'b1);
      if (cycle == first + 1) upset(upset_name, 1'b0);
      if (cycle > RunCycles + 2000) $fatal(1, "gate upset: the stimulus did not end");
    end

    @(negedge clk_i);
    #6;
    finish_run();
  end

  // outputs compared late in every cycle
  always @(negedge clk_i) begin
    logic [1:0] reports;
    #4;
    if (!compare_skip() && unequal_outputs(1'b0) != 0) begin
      unequal_cycles++;
      if (unequal_cycles <= 3) begin
        $display("gate upset: cycle %0d", cycle);
        void'(unequal_outputs(1'b1));
      end
    end

    reports = report_outputs();
    if (reports[1] === 1'b1) reference_reports++;
    if (reports[0] === 1'b1) upset_reports++;
    cycle++;
  end

  // A copy upset must leave every output equal and be counted as the unit says. An upset of the
  // state that the copies share must change an output, which shows that the comparison sees it.
  task automatic finish_run;
    int counted;
    int expected;
    bit passed;
    counted  = upsets_counted();
    expected = upsets_expected(upset_name);
    $display("gate upset %s: %0d cycles, %0d with unequal outputs, counted %0d times of %0d",
             upset_name, cycle, unequal_cycles, counted, expected);
    if (reference_reports != 0) begin
      $display("gate upset %s: the reference copy reported an upset in %0d cycles", upset_name,
               reference_reports);
    end
    if (expect_result == "equal") begin
      passed = unequal_cycles == 0 && counted == expected && reference_reports == 0;
    end else begin
      passed = unequal_cycles != 0;
    end
    if (!passed) $fatal(1, "gate upset %s: expected %s outputs", upset_name, expect_result);
    $display("GATE UPSET PASSED");
    $finish;
  endtask

endmodule
