module bht_regfile_counters
  import bht_pkg::*;
#(
    parameter int unsigned Links = bht_pkg::NumLinks,
    parameter int unsigned Pairs = bht_pkg::NumPairs,
    parameter int unsigned Sectors = bht_pkg::NumSectors,
    parameter int unsigned Pipes = bht_pkg::NumPipes,
    localparam int unsigned CountAddrWidth = 10
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    input align_count_t                                           align_reg_count_i,
    input logic         [         Pairs-1:0]                      geom_reg_bend_drop_i,
    input logic         [       Sectors-1:0][TruncCountWidth-1:0] dist_reg_trunc_i,
    input logic         [       Sectors-1:0]                      sector_reg_overflow_i,
    input logic         [         Pipes-1:0]                      line_reg_reject_i,
    input logic         [MergeDropWidth-1:0]                      merge_reg_owner_drop_i,
    input logic         [MergeDropWidth-1:0]                      merge_reg_dup_drop_i,
    input geom_ecc_t    [         Pairs-1:0]                      geom_reg_ecc_i,

    input logic             reset_reg_upset_i,
    input logic             align_reg_upset_i,
    input logic             sched_reg_upset_i,
    input logic [Pairs-1:0] geom_reg_upset_i,
    input logic             dist_reg_upset_i,
    input logic             regfile_upset_i,

    input  logic [CountAddrWidth-1:0] read_addr_i,
    output logic [  CounterWidth-1:0] count_o,
    output logic [              31:0] table_error_o
);

  localparam int unsigned IncWidth = 4;
  localparam int unsigned TableErrorPairWidth = 4;

  function automatic logic [CounterWidth-1:0] saturate(logic [CounterWidth-1:0] count,
                                                       logic [IncWidth-1:0] inc);
    logic [CounterWidth:0] sum;
    sum = {1'b0, count} + (CounterWidth + 1)'(inc);
    return sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
  endfunction

  // increments summed over the pairs and pipelines
  logic [IncWidth-1:0] bend_inc;
  logic [IncWidth-1:0] reject_inc;
  logic [IncWidth-1:0] correction_inc;
  logic [IncWidth-1:0] uncorrectable_inc;
  logic [IncWidth-1:0] table_drop_inc;
  logic [IncWidth-1:0] sweep_inc;
  logic upset_inc;

  always_comb begin
    bend_inc = '0;
    correction_inc = '0;
    uncorrectable_inc = '0;
    table_drop_inc = '0;
    sweep_inc = '0;
    for (int pair = 0; pair < Pairs; pair++) begin
      bend_inc = bend_inc + IncWidth'(geom_reg_bend_drop_i[pair]);
      correction_inc = correction_inc + IncWidth'(geom_reg_ecc_i[pair].corrected);
      uncorrectable_inc = uncorrectable_inc + IncWidth'(geom_reg_ecc_i[pair].uncorrectable);
      table_drop_inc = table_drop_inc + IncWidth'(geom_reg_ecc_i[pair].drop);
      sweep_inc = sweep_inc + IncWidth'(geom_reg_ecc_i[pair].sweep);
    end
    reject_inc = '0;
    for (int pipe = 0; pipe < Pipes; pipe++) begin
      reject_inc = reject_inc + IncWidth'(line_reg_reject_i[pipe]);
    end
  end

  // every unit registers its own upset bit, so one upset is counted in one cycle
  assign upset_inc = reset_reg_upset_i | align_reg_upset_i | sched_reg_upset_i |
      (|geom_reg_upset_i) | dist_reg_upset_i | regfile_upset_i;

  // counters
  logic [Links-1:0][NumErrorKinds-1:0][CounterWidth-1:0] link_count_q;
  logic [Sectors-1:0][CounterWidth-1:0] trunc_count_q;
  logic [Sectors-1:0][CounterWidth-1:0] overflow_count_q;
  logic [CounterWidth-1:0] bend_count_q;
  logic [CounterWidth-1:0] reject_count_q;
  logic [CounterWidth-1:0] owner_count_q;
  logic [CounterWidth-1:0] dup_count_q;
  logic [CounterWidth-1:0] event_count_q;
  logic [CounterWidth-1:0] resync_count_q;
  logic [CounterWidth-1:0] lock_count_q;
  logic [CounterWidth-1:0] correction_count_q;
  logic [CounterWidth-1:0] uncorrectable_count_q;
  logic [CounterWidth-1:0] table_drop_count_q;
  logic [CounterWidth-1:0] sweep_count_q;
  logic [CounterWidth-1:0] upset_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_count_q <= '0;
      trunc_count_q <= '0;
      overflow_count_q <= '0;
      bend_count_q <= '0;
      reject_count_q <= '0;
      owner_count_q <= '0;
      dup_count_q <= '0;
      event_count_q <= '0;
      resync_count_q <= '0;
      lock_count_q <= '0;
      correction_count_q <= '0;
      uncorrectable_count_q <= '0;
      table_drop_count_q <= '0;
      sweep_count_q <= '0;
      upset_count_q <= '0;
    end else if (clear_i) begin
      link_count_q <= '0;
      trunc_count_q <= '0;
      overflow_count_q <= '0;
      bend_count_q <= '0;
      reject_count_q <= '0;
      owner_count_q <= '0;
      dup_count_q <= '0;
      event_count_q <= '0;
      resync_count_q <= '0;
      lock_count_q <= '0;
      correction_count_q <= '0;
      uncorrectable_count_q <= '0;
      table_drop_count_q <= '0;
      sweep_count_q <= '0;
      upset_count_q <= '0;
    end else begin
      for (int link = 0; link < Links; link++) begin
        for (int kind = 0; kind < NumErrorKinds; kind++) begin
          link_count_q[link][kind] <= saturate(link_count_q[link][kind],
                                               IncWidth'(align_reg_count_i.link_error[link][kind]));
        end
      end
      for (int sector = 0; sector < Sectors; sector++) begin
        trunc_count_q[sector] <= saturate(trunc_count_q[sector], dist_reg_trunc_i[sector]);
        overflow_count_q[sector] <= saturate(
            overflow_count_q[sector], IncWidth'(sector_reg_overflow_i[sector])
        );
      end
      bend_count_q <= saturate(bend_count_q, bend_inc);
      reject_count_q <= saturate(reject_count_q, reject_inc);
      owner_count_q <= saturate(owner_count_q, IncWidth'(merge_reg_owner_drop_i));
      dup_count_q <= saturate(dup_count_q, IncWidth'(merge_reg_dup_drop_i));
      event_count_q <= saturate(event_count_q, IncWidth'(align_reg_count_i.event_done));
      resync_count_q <= saturate(resync_count_q, IncWidth'(align_reg_count_i.resync));
      lock_count_q <= saturate(lock_count_q, IncWidth'(align_reg_count_i.lock));
      correction_count_q <= saturate(correction_count_q, correction_inc);
      uncorrectable_count_q <= saturate(uncorrectable_count_q, uncorrectable_inc);
      table_drop_count_q <= saturate(table_drop_count_q, table_drop_inc);
      sweep_count_q <= saturate(sweep_count_q, sweep_inc);
      upset_count_q <= saturate(upset_count_q, IncWidth'(upset_inc));
    end
  end

  // latest uncorrectable find, the lowest pair of one cycle
  typedef struct packed {
    logic valid;
    logic [LutPairWidth-1:0] pair;
    logic [LutIndexWidth-1:0] index;
  } table_error_t;

  table_error_t find;
  table_error_t table_error_q;

  always_comb begin
    find = '0;
    for (int pair = Pairs - 1; pair >= 0; pair--) begin
      if (geom_reg_ecc_i[pair].uncorrectable) begin
        find = '{valid: 1'b1, pair: LutPairWidth'(pair), index: geom_reg_ecc_i[pair].index};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_error_q <= '0;
    end else if (clear_i) begin
      table_error_q <= '0;
    end else if (find.valid) begin
      table_error_q <= find;
    end
  end

  assign table_error_o = {
    table_error_q.valid,
    (31 - TableErrorPairWidth - LutIndexWidth)'(0),
    TableErrorPairWidth'(table_error_q.pair),
    table_error_q.index
  };

  // read data, by word address
  logic [4:0] read_link;
  logic [2:0] read_kind;
  logic [2:0] read_sector;

  assign read_link   = read_addr_i[7:3];
  assign read_kind   = read_addr_i[2:0];
  assign read_sector = read_addr_i[2:0];

  always_comb begin
    count_o = '0;
    if (read_addr_i[9:8] == AddrLinkCountBase[11:10]) begin
      count_o = link_count_q[read_link][read_kind];
    end else if (read_addr_i[9:3] == AddrTruncCountBase[11:5]) begin
      count_o = trunc_count_q[read_sector];
    end else if (read_addr_i[9:3] == AddrOverflowCountBase[11:5]) begin
      count_o = overflow_count_q[read_sector];
    end else begin
      case (read_addr_i)
        AddrBendDropCount[11:2]: count_o = bend_count_q;
        AddrFitRejectCount[11:2]: count_o = reject_count_q;
        AddrOwnerDropCount[11:2]: count_o = owner_count_q;
        AddrEventCount[11:2]: count_o = event_count_q;
        AddrResyncCount[11:2]: count_o = resync_count_q;
        AddrLockCount[11:2]: count_o = lock_count_q;
        AddrDupDropCount[11:2]: count_o = dup_count_q;
        AddrCorrectionCount[11:2]: count_o = correction_count_q;
        AddrUncorrectableCount[11:2]: count_o = uncorrectable_count_q;
        AddrTableDropCount[11:2]: count_o = table_drop_count_q;
        AddrSweepCount[11:2]: count_o = sweep_count_q;
        AddrUpsetCount[11:2]: count_o = upset_count_q;
        default: ;
      endcase
    end
  end

endmodule
