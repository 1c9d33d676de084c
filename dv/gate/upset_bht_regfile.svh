// register addresses of bht_pkg, copied by make
`include "addresses.svh"

localparam int RunCycles = 3000;
localparam int UnknownCycles = 2;
localparam int ResetCycles = 8;
localparam int ResetEnd = UnknownCycles + ResetCycles;
localparam int LockCycle = 80;
localparam int Period = 36;
localparam int DescOffset = 21;
localparam int UpsetCycle = 1500;
localparam int StageWords = 16;
localparam int Pairs = 9;
localparam int TableWaitMax = 40;
// single counters below the upset counter
localparam int TotalCounters = (AddrUpsetCount - AddrBendDropCount) / 4;

// fields of reg_geom_lut_o, whose width is checked below
localparam int LutWidth = 86;
localparam int LutReq = 85;
localparam int LutPairLow = 80;

typedef enum int {
  ApbIdle,
  ApbSetup,
  ApbAccess
} apb_state_e;

apb_state_e apb_state = ApbIdle;
logic apb_done;
int table_wait = -1;
int closing_step;
bit closing_done;
bit count_read;
int count_reference = -1;
int count_upset = -1;

function automatic logic [1023:0] random_word();
  logic [1023:0] value;
  for (int i = 0; i < 32; i++) value[32*i+:32] = $random(seed);
  return value;
endfunction

function automatic bit chance(int one_in);
  return ($random(seed) & 32'h7fff_ffff) % one_in == 0;
endfunction

function automatic int random_below(int limit);
  return ($random(seed) & 32'h7fff_ffff) % limit;
endfunction

function automatic logic [15:0] table_address(int pair, int entry, bit high);
  return AddrLutBase + 16'(pair) * AddrLutPairStride + 16'(entry * 8) + (high ? 16'd4 : 16'd0);
endfunction

function automatic logic [15:0] random_table_address();
  return table_address(random_below(Pairs), random_below(256), random_below(2) != 0);
endfunction

task automatic start_access(logic write, logic [15:0] address, logic [31:0] data);
  psel_i = 1'b1;
  penable_i = 1'b0;
  pwrite_i = write;
  paddr_i = address;
  pwdata_i = data;
  pstrb_i = 4'hf;
  pprot_i = 3'(random_below(8));
  apb_state = ApbSetup;
endtask

// random traffic over every register kind and the tables; the upset counter is read only once,
// at the end, because its value differs between the copies
task automatic start_random_access(int cycle);
  int choice;
  int kind;
  logic [15:0] counter;
  choice = random_below(100);
  kind   = random_below(4);
  // From the upset on the traffic only reads, so that a wrong value left in the registers is
  // still there for the closing reads, and the counters are no longer cleared.
  if (cycle >= UpsetCycle) begin
    case (kind)
      0: start_access(1'b0, AddrStageBase + 16'(4 * random_below(StageWords)), '0);
      1: start_access(1'b0, AddrActiveBase + 16'(4 * random_below(StageWords)), '0);
      2: start_access(1'b0, AddrStatus, '0);
      default: start_access(1'b0, random_table_address(), '0);
    endcase
  end else if (choice < 22) begin
    start_access(1'b1, AddrStageBase + 16'(4 * random_below(StageWords)), random_word());
  end else if (choice < 36) begin
    start_access(1'b0, AddrStageBase + 16'(4 * random_below(StageWords)), '0);
  end else if (choice < 48) begin
    start_access(1'b0, AddrActiveBase + 16'(4 * random_below(StageWords)), '0);
  end else if (choice < 54) begin
    // commit and counter clear; a re-lock would need a timer that reacts
    start_access(1'b1, AddrCtrl, random_word() & 32'h5);
  end else if (choice < 59) begin
    start_access(1'b1, AddrScrub, random_word());
  end else if (choice < 65) begin
    start_access(1'b0, AddrScrub, '0);
  end else if (choice < 70) begin
    case (kind)
      0: start_access(1'b0, AddrId, '0);
      1: start_access(1'b0, AddrBuild, '0);
      2: start_access(1'b0, AddrStatus, '0);
      default: start_access(1'b0, AddrTableError, '0);
    endcase
  end else if (choice < 76) begin
    case (kind)
      0: counter = AddrLinkCountBase + 16'(32 * random_below(18) + 4 * random_below(5));
      1: counter = AddrTruncCountBase + 16'(4 * random_below(8));
      default: counter = AddrBendDropCount + 16'(4 * random_below(TotalCounters));
    endcase
    start_access(1'b0, counter, '0);
  end else if (choice < 92) begin
    start_access(random_below(3) != 0, random_table_address(), random_word());
  end else begin
    // unmapped, read-only and partial-strobe accesses end with an error
    case (kind)
      0: start_access(random_below(2), 16'h3000 + 16'(4 * random_below(64)), random_word());
      1: start_access(1'b1, AddrStatus, random_word());
      default: begin
        start_access(1'b1, AddrStageBase + 16'(4 * random_below(StageWords)), random_word());
        pstrb_i = 4'(random_below(15));
      end
    endcase
  end
endtask

// a table write that carries the holding register and its full flag, every staging and active
// word, SCRUB, STATUS, and last the upset counter
task automatic start_closing_access;
  if (closing_step == 0) begin
    start_access(1'b1, table_address(0, 0, 1'b1), random_word());
  end else if (closing_step <= StageWords) begin
    start_access(1'b0, AddrStageBase + 16'(4 * (closing_step - 1)), '0);
  end else if (closing_step <= 2 * StageWords) begin
    start_access(1'b0, AddrActiveBase + 16'(4 * (closing_step - 1 - StageWords)), '0);
  end else if (closing_step == 2 * StageWords + 1) begin
    start_access(1'b0, AddrScrub, '0);
  end else if (closing_step == 2 * StageWords + 2) begin
    start_access(1'b0, AddrStatus, '0);
  end else begin
    start_access(1'b0, AddrUpsetCount, '0);
    count_read = 1'b1;
  end
  closing_step++;
endtask

task automatic drive_apb(int cycle);
  if (apb_state == ApbSetup) begin
    penable_i = 1'b1;
    apb_state = ApbAccess;
    return;
  end
  if (apb_state == ApbAccess && !apb_done) return;

  if (count_read) closing_done = 1'b1;
  psel_i = 1'b0;
  penable_i = 1'b0;
  apb_state = ApbIdle;
  if (closing_done) return;
  if (cycle >= RunCycles) start_closing_access();
  else if (!chance(3)) start_random_access(cycle);
endtask

// the table answers a request after up to one period, with random data and errors
task automatic drive_table;
  geom_reg_lut_ack_i   = '0;
  geom_reg_lut_rdata_i = {random_word(), random_word()};
  geom_reg_lut_error_i = random_word() & random_word() & random_word();
  if (reference_reg_geom_lut_o[LutReq] !== 1'b1) return;
  if (table_wait < 0) begin
    table_wait = random_below(TableWaitMax);
  end else if (table_wait == 0) begin
    geom_reg_lut_ack_i[reference_reg_geom_lut_o[LutPairLow+:4]] = 1'b1;
    table_wait = -1;
  end else begin
    table_wait--;
  end
endtask

// a locked timer, and counted events on one cycle in sixteen; the upset inputs stay low, so
// that the counter holds the register file's own upsets only
task automatic drive_events(int cycle);
  align_reg_locked_i = cycle >= LockCycle;
  align_reg_period_start_i = cycle >= LockCycle && (cycle - LockCycle) % Period == 0;
  align_reg_desc_valid_i = cycle >= LockCycle && (cycle - LockCycle) % Period == DescOffset;
  align_reg_desc_i = random_word();
  align_reg_count_i = chance(16) ? random_word() : '0;
  geom_reg_bend_drop_i = chance(16) ? random_word() : '0;
  dist_reg_trunc_i = chance(16) ? random_word() : '0;
  sector_reg_overflow_i = chance(16) ? random_word() : '0;
  line_reg_reject_i = chance(16) ? random_word() : '0;
  merge_reg_owner_drop_i = chance(16) ? random_word() : '0;
  merge_reg_dup_drop_i = chance(16) ? random_word() : '0;
  geom_reg_ecc_i = chance(16) ? random_word() : '0;
endtask

task automatic drive(int cycle);
  if (cycle == 0 && $bits(reference_reg_geom_lut_o) != LutWidth)
    $fatal(1, "gate upset: reg_geom_lut_o is not %0d bits", LutWidth);
  if (cycle == UnknownCycles) rst_ni = 1'b0;
  if (cycle == UnknownCycles + ResetCycles / 2) set_inputs(1'b0);
  if (cycle == ResetEnd) rst_ni = 1'b1;
  if (cycle < ResetEnd) return;
  drive_events(cycle);
  drive_table();
  drive_apb(cycle);
endtask

// the transfer ends where the reference copy gives PREADY
always @(negedge clk_i) begin
  #4;
  apb_done = psel_i === 1'b1 && penable_i === 1'b1 && reference_pready_o === 1'b1;
  if (apb_done && count_read) begin
    count_reference = reference_prdata_o;
    count_upset = upset_prdata_o;
  end
end

function automatic bit stimulus_done();
  return closing_done;
endfunction

// PRDATA of the upset counter read is checked by upsets_counted instead
function automatic bit compare_skip();
  return count_read && psel_i === 1'b1 && penable_i === 1'b1;
endfunction

function automatic int upsets_counted();
  $display("gate upset: upset counter %0d in the reference, %0d in the upset copy",
           count_reference, count_upset);
  return count_upset - count_reference;
endfunction

function automatic int upsets_expected(string name);
  return 1;
endfunction

function automatic int upset_cycle(string name);
  return UpsetCycle;
endfunction

// Flops whose reset value is one are mapped with inverters and have no named output, so the
// bits below are ones that reset to zero. The votes (q_o) feed all three copies. Icarus forces
// a bit select only to a constant.
task automatic upset(string name, bit on);
  if (name == "staging_copy1_bit425") begin
    if (!on) begin
      release u_upset.u_tmr_staging.\copy1_q[425] ;
    end else if (u_upset.u_tmr_staging.\copy1_q[425] ) begin
      force u_upset.u_tmr_staging.\copy1_q[425] = 1'b0;
    end else begin
      force u_upset.u_tmr_staging.\copy1_q[425] = 1'b1;
    end
  end else if (name == "active_copy2_bit300") begin
    if (!on) begin
      release u_upset.u_tmr_active.\copy2_q[300] ;
    end else if (u_upset.u_tmr_active.\copy2_q[300] ) begin
      force u_upset.u_tmr_active.\copy2_q[300] = 1'b0;
    end else begin
      force u_upset.u_tmr_active.\copy2_q[300] = 1'b1;
    end
  end else if (name == "scrub_copy0") begin
    if (!on) begin
      release u_upset.u_tmr_scrub.copy0_q;
    end else if (u_upset.u_tmr_scrub.copy0_q) begin
      force u_upset.u_tmr_scrub.copy0_q = 1'b0;
    end else begin
      force u_upset.u_tmr_scrub.copy0_q = 1'b1;
    end
  end else if (name == "pending_copy1") begin
    if (!on) begin
      release u_upset.u_tmr_pending.copy1_q;
    end else if (u_upset.u_tmr_pending.copy1_q) begin
      force u_upset.u_tmr_pending.copy1_q = 1'b0;
    end else begin
      force u_upset.u_tmr_pending.copy1_q = 1'b1;
    end
  end else if (name == "hold_copy2_bit7") begin
    if (!on) begin
      release u_upset.u_tmr_hold.\copy2_q[7] ;
    end else if (u_upset.u_tmr_hold.\copy2_q[7] ) begin
      force u_upset.u_tmr_hold.\copy2_q[7] = 1'b0;
    end else begin
      force u_upset.u_tmr_hold.\copy2_q[7] = 1'b1;
    end
  end else if (name == "hold_full_copy1") begin
    if (!on) begin
      release u_upset.u_tmr_hold_full.copy1_q;
    end else if (u_upset.u_tmr_hold_full.copy1_q) begin
      force u_upset.u_tmr_hold_full.copy1_q = 1'b0;
    end else begin
      force u_upset.u_tmr_hold_full.copy1_q = 1'b1;
    end
  end else if (name == "request_copy0_valid") begin
    if (!on) begin
      release u_upset.u_tmr_request_valid.copy0_q;
    end else if (u_upset.u_tmr_request_valid.copy0_q) begin
      force u_upset.u_tmr_request_valid.copy0_q = 1'b0;
    end else begin
      force u_upset.u_tmr_request_valid.copy0_q = 1'b1;
    end
  end else if (name == "staging_vote_bit425") begin
    if (!on) begin
      release u_upset.u_tmr_staging.q_o[425];
    end else if (u_upset.u_tmr_staging.q_o[425]) begin
      force u_upset.u_tmr_staging.q_o[425] = 1'b0;
    end else begin
      force u_upset.u_tmr_staging.q_o[425] = 1'b1;
    end
  end else if (name == "active_vote_bit300") begin
    if (!on) begin
      release u_upset.u_tmr_active.q_o[300];
    end else if (u_upset.u_tmr_active.q_o[300]) begin
      force u_upset.u_tmr_active.q_o[300] = 1'b0;
    end else begin
      force u_upset.u_tmr_active.q_o[300] = 1'b1;
    end
  end else if (name == "scrub_vote") begin
    if (!on) begin
      release u_upset.u_tmr_scrub.q_o;
    end else if (u_upset.u_tmr_scrub.q_o) begin
      force u_upset.u_tmr_scrub.q_o = 1'b0;
    end else begin
      force u_upset.u_tmr_scrub.q_o = 1'b1;
    end
  end else if (name == "hold_full_vote") begin
    if (!on) begin
      release u_upset.u_tmr_hold_full.q_o;
    end else if (u_upset.u_tmr_hold_full.q_o) begin
      force u_upset.u_tmr_hold_full.q_o = 1'b0;
    end else begin
      force u_upset.u_tmr_hold_full.q_o = 1'b1;
    end
  end else begin
    $fatal(1, "gate upset: no case %s for bht_regfile", name);
  end
endtask
