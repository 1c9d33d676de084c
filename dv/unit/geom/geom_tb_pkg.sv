package geom_tb_pkg;
  import bht_pkg::*;

  localparam int unsigned LutDepth = 256;

  typedef struct {
    longint cycle;
    bit drop;
    geom_stub_t stub;
  } geom_expect_t;

  // a hand-computed lookup
  typedef struct {
    int index;
    logic [WordWidth-1:0] entry;
    int strip;
    int column;
    int bend;
    int tolerance;
    bit kept;
    int phi;
    int z;
    int col_lo;
    int col_hi;
  } arith_case_t;

  // table contents and the lookup arithmetic of the specification
  class geom_model;
    logic [WordWidth-1:0] table_entry[LutDepth];

    function new();
      foreach (table_entry[i]) table_entry[i] = '0;
    endfunction

    static function int field(logic [WordWidth-1:0] entry, int high, int low);
      return int'((entry >> low) & ((64'd1 << (high - low + 1)) - 1));
    endfunction

    static function int signed_field(logic [WordWidth-1:0] entry, int high, int low);
      int value = field(entry, high, low);
      int width = high - low + 1;
      return (value >= (1 << (width - 1))) ? value - (1 << width) : value;
    endfunction

    // returns 1 when the stub passes the bend filter
    function bit lookup(lane_slot_t lane, int bend_tol, output geom_stub_t stub);
      logic [WordWidth-1:0] entry;
      int strip;
      int column;
      int bend;
      int phi;
      int z;
      int estimate;
      int low;
      int high;
      int col_lo;
      int col_hi;
      bit usable;

      entry = table_entry[128*int'(lane.link[0])+int'(lane.word.module_id)];
      strip = int'(lane.word.strip);
      column = int'(lane.word.column);
      bend = int'($signed(lane.word.bend));

      phi = (field(entry, 47, 34) + ((strip * field(entry, 33, 26)) >> 4)) % (1 << PhiWidth);
      z = signed_field(entry, 25, 12) + column * field(entry, 11, 6);
      estimate = bend * signed_field(entry, 5, 0);
      low = estimate - bend_tol + 496;
      high = estimate + bend_tol + 496;
      col_lo = (low + 31) >>> 5;
      if (col_lo < 0) col_lo = 0;
      col_hi = high >>> 5;
      if (col_hi > NumCols - 1) col_hi = NumCols - 1;
      usable = field(entry, 63, 63) == 1 && field(entry, 62, 60) != 7 && col_lo <= col_hi;

      stub.valid = usable;
      stub.link = lane.link;
      stub.index = lane.index;
      stub.layer = 3'(field(entry, 62, 60));
      stub.radius = RadiusWidth'(field(entry, 59, 48));
      stub.phi = PhiWidth'(phi);
      stub.z = ZWidth'(z);
      stub.col_lo = ColWidth'(col_lo);
      stub.col_hi = ColWidth'(col_hi);
      return usable;
    endfunction
  endclass

endpackage
