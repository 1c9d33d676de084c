// a hierarchical reference into a generate block takes only constant indices in Verilator 5.052,
// so every pair is spelt out
`define BHT_UPSET_LUT(p) tb_top.u_dut.g_geom[p].u_geom.u_lut.g_flop.mem_q

interface bht_upset_if (
    input logic clk
);
  import bht_pkg::*;

  // geometry table words, {check bits, entry}
  task automatic table_flip(int pair, int index, logic [CodeWidth-1:0] mask);
    if (index < 0 || index >= 256) $fatal(1, "table_flip: no entry %0d", index);
    case (pair)
      0: `BHT_UPSET_LUT(0) [index] ^= mask;
      1: `BHT_UPSET_LUT(1) [index] ^= mask;
      2: `BHT_UPSET_LUT(2) [index] ^= mask;
      3: `BHT_UPSET_LUT(3) [index] ^= mask;
      4: `BHT_UPSET_LUT(4) [index] ^= mask;
      5: `BHT_UPSET_LUT(5) [index] ^= mask;
      6: `BHT_UPSET_LUT(6) [index] ^= mask;
      7: `BHT_UPSET_LUT(7) [index] ^= mask;
      8: `BHT_UPSET_LUT(8) [index] ^= mask;
      default: $fatal(1, "table_flip: no pair %0d", pair);
    endcase
  endtask

  task automatic table_peek(int pair, int index, output logic [CodeWidth-1:0] word);
    if (index < 0 || index >= 256) $fatal(1, "table_peek: no entry %0d", index);
    case (pair)
      0: word = `BHT_UPSET_LUT(0) [index];
      1: word = `BHT_UPSET_LUT(1) [index];
      2: word = `BHT_UPSET_LUT(2) [index];
      3: word = `BHT_UPSET_LUT(3) [index];
      4: word = `BHT_UPSET_LUT(4) [index];
      5: word = `BHT_UPSET_LUT(5) [index];
      6: word = `BHT_UPSET_LUT(6) [index];
      7: word = `BHT_UPSET_LUT(7) [index];
      8: word = `BHT_UPSET_LUT(8) [index];
      default: $fatal(1, "table_peek: no pair %0d", pair);
    endcase
  endtask

endinterface

`undef BHT_UPSET_LUT
