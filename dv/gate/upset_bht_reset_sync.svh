localparam int RunCycles = 400;
localparam int UnknownCycles = 2;
localparam int ResetCycles = 8;
localparam int ResetEnd = UnknownCycles + ResetCycles;
// a second reset, with upsets inside it and while it is released
localparam int SecondReset = 200;
localparam int SecondResetEnd = SecondReset + 5;
localparam int SteadyCycle = 100;

task automatic drive(int cycle);
  if (cycle == UnknownCycles || cycle == SecondReset) rst_ni = 1'b0;
  if (cycle == ResetEnd || cycle == SecondResetEnd) rst_ni = 1'b1;
endtask

function automatic bit stimulus_done();
  return 1'b1;
endfunction

function automatic bit compare_skip();
  return 1'b0;
endfunction

function automatic int upsets_counted();
  return upset_reports;
endfunction

// The synchronizer counts a disagreement only once every chain was out of reset in the cycle
// before, so an upset in reset or in the two release cycles is not counted.
function automatic int upsets_expected(string name);
  if (name == "chain2_last_reset" || name == "chain0_meta_release" || name == "chain1_last_release")
    return 0;
  return 1;
endfunction

// the cases named *_release are forced over the first rising edge after the second reset ends,
// when the first flop of each chain takes the one
function automatic int upset_cycle(string name);
  if (name == "chain2_last_reset") return SecondReset + 2;
  if (name == "chain0_meta_release" || name == "chain1_last_release" || name == "vote_release")
    return SecondResetEnd;
  return SteadyCycle;
endfunction

// The chains are named g_chain[0] to g_chain[2], with meta_q and last_q, and rst_no is their
// vote.
task automatic upset(string name, bit on);
  if (name == "chain0_meta" || name == "chain0_meta_release") begin
    if (!on) begin
      release u_upset.\g_chain[0].meta_q ;
    end else if (u_upset.\g_chain[0].meta_q ) begin
      force u_upset.\g_chain[0].meta_q = 1'b0;
    end else begin
      force u_upset.\g_chain[0].meta_q = 1'b1;
    end
  end else if (name == "chain1_meta") begin
    if (!on) begin
      release u_upset.\g_chain[1].meta_q ;
    end else if (u_upset.\g_chain[1].meta_q ) begin
      force u_upset.\g_chain[1].meta_q = 1'b0;
    end else begin
      force u_upset.\g_chain[1].meta_q = 1'b1;
    end
  end else if (name == "chain2_meta") begin
    if (!on) begin
      release u_upset.\g_chain[2].meta_q ;
    end else if (u_upset.\g_chain[2].meta_q ) begin
      force u_upset.\g_chain[2].meta_q = 1'b0;
    end else begin
      force u_upset.\g_chain[2].meta_q = 1'b1;
    end
  end else if (name == "chain0_last") begin
    if (!on) begin
      release u_upset.\g_chain[0].last_q ;
    end else if (u_upset.\g_chain[0].last_q ) begin
      force u_upset.\g_chain[0].last_q = 1'b0;
    end else begin
      force u_upset.\g_chain[0].last_q = 1'b1;
    end
  end else if (name == "chain1_last" || name == "chain1_last_release") begin
    if (!on) begin
      release u_upset.\g_chain[1].last_q ;
    end else if (u_upset.\g_chain[1].last_q ) begin
      force u_upset.\g_chain[1].last_q = 1'b0;
    end else begin
      force u_upset.\g_chain[1].last_q = 1'b1;
    end
  end else if (name == "chain2_last" || name == "chain2_last_reset") begin
    if (!on) begin
      release u_upset.\g_chain[2].last_q ;
    end else if (u_upset.\g_chain[2].last_q ) begin
      force u_upset.\g_chain[2].last_q = 1'b0;
    end else begin
      force u_upset.\g_chain[2].last_q = 1'b1;
    end
  end else if (name == "vote" || name == "vote_release") begin
    if (!on) begin
      release u_upset.rst_no;
    end else if (u_upset.rst_no) begin
      force u_upset.rst_no = 1'b0;
    end else begin
      force u_upset.rst_no = 1'b1;
    end
  end else begin
    $fatal(1, "gate upset: no case %s for bht_reset_sync", name);
  end
endtask
