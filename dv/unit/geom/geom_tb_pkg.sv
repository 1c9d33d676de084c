package geom_tb_pkg;
  import bht_pkg::*;

  localparam int unsigned LutDepth = 256;
  localparam int unsigned PulseWindow = 8;
  localparam int unsigned FindDelay = 2;

  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [WordWidth-1:0] entry_t;

  typedef enum int {
    ReadGood,
    ReadCorrected,
    ReadUncorrectable
  } outcome_e;

  typedef enum int {
    FromLookup,
    FromScrub,
    FromApb
  } reader_e;

  typedef enum int {
    PulseCorrected,
    PulseUncorrectable,
    PulseSweep
  } pulse_e;

  typedef struct {
    longint cycle;
    bit drop;
    bit table_drop;
    geom_stub_t stub;
  } geom_expect_t;

  // one table read, its outcome known FindDelay cycles later
  typedef struct {
    longint cycle;
    reader_e reader;
    int index;
    outcome_e outcome;
    entry_t entry;
  } table_read_t;

  // an ecc pulse due within PulseWindow cycles of its table cycle
  typedef struct {
    longint cycle;
    pulse_e kind;
    int index;
  } pulse_t;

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

  function automatic code_t encode(entry_t entry);
    return {ecc_check(entry), entry};
  endfunction

  function automatic outcome_e decode(code_t code, output entry_t entry);
    logic [EccWidth-1:0] syndrome;
    entry = code[WordWidth-1:0];
    syndrome = code[CodeWidth-1:WordWidth] ^ ecc_check(entry);
    if (syndrome == '0) return ReadGood;
    for (int j = 0; j < EccWidth; j++) begin
      if (syndrome == EccWidth'(1 << j)) return ReadCorrected;
    end
    for (int i = 0; i < WordWidth; i++) begin
      if (syndrome == EccColumn[i]) begin
        entry[i] = ~entry[i];
        return ReadCorrected;
      end
    end
    return ReadUncorrectable;
  endfunction

  function automatic bit has_error(code_t code);
    entry_t entry;
    return decode(code, entry) != ReadGood;
  endfunction

  // the column table of the specification, built here without the package's function
  function automatic int column_mismatches();
    logic [EccWidth-1:0] weight_five[8] = '{8'h1F, 8'h2F, 8'h37, 8'h3B, 8'h3D, 8'h3E, 8'h4F, 8'h57};
    int next = 0;
    int wrong = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        if (EccColumn[next] != EccWidth'(value)) wrong++;
        next++;
      end
    end
    if (next != 56) wrong++;
    foreach (weight_five[k]) if (EccColumn[56+k] != weight_five[k]) wrong++;
    return wrong;
  endfunction

  class geom_model;
    code_t table_code[LutDepth];
    bit known[LutDepth];
    longint written_cycle[LutDepth];

    bit writeback_valid;
    int writeback_index;
    entry_t writeback_entry;
    bit writeback_at_start;
    int scrub_pointer;

    table_read_t reads[$];
    pulse_t pulses[$];

    int corrections;
    int finds;
    int sweeps;
    int queued;
    int not_queued;
    int cancelled;

    function new();
      foreach (table_code[i]) begin
        table_code[i] = encode('0);
        known[i] = 1'b0;
        written_cycle[i] = -100;
      end
      corrections = 0;
      finds = 0;
      sweeps = 0;
      queued = 0;
      not_queued = 0;
      cancelled = 0;
      reset_state();
    endfunction

    static function int field(logic [WordWidth-1:0] entry, int high, int low);
      return int'((entry >> low) & ((64'd1 << (high - low + 1)) - 1));
    endfunction

    static function int signed_field(logic [WordWidth-1:0] entry, int high, int low);
      int value = field(entry, high, low);
      int width = high - low + 1;
      return (value >= (1 << (width - 1))) ? value - (1 << width) : value;
    endfunction

    static function int lane_index(lane_slot_t lane);
      return 128 * int'(lane.link[0]) + int'(lane.word.module_id);
    endfunction

    // returns 1 when the stub passes the bend filter
    static function bit transform(logic [WordWidth-1:0] entry, lane_slot_t lane, int bend_tol,
                                  output geom_stub_t stub);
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

    // lookup of the current table without side effects
    function bit lookup(lane_slot_t lane, int bend_tol, output geom_stub_t stub);
      entry_t entry;
      void'(decode(table_code[lane_index(lane)], entry));
      return transform(entry, lane, bend_tol, stub);
    endfunction

    function entry_t entry(int index);
      entry_t value;
      void'(decode(table_code[index], value));
      return value;
    endfunction

    // reset clears the write-back, the scrub pointer and the reads in the decoder; pulses not
    // yet seen may have been lost
    function void reset_state();
      writeback_valid = 1'b0;
      writeback_index = 0;
      writeback_entry = '0;
      writeback_at_start = 1'b0;
      scrub_pointer = 0;
      reads.delete();
      pulses.delete();
    endfunction

    function void begin_cycle();
      writeback_at_start = writeback_valid;
    endfunction

    function table_read_t read(longint now, reader_e reader, int index);
      table_read_t item;
      item.cycle   = now;
      item.reader  = reader;
      item.index   = index;
      item.outcome = decode(table_code[index], item.entry);
      if (item.outcome == ReadUncorrectable) begin
        pulses.push_back('{cycle: now, kind: PulseUncorrectable, index: index});
        finds++;
      end
      reads.push_back(item);
      return item;
    endfunction

    function void write(longint now, int index, entry_t value);
      table_code[index] = encode(value);
      known[index] = 1'b1;
      written_cycle[index] = now;
    endfunction

    // returns 1 for an uncorrectable code word, which writes nothing and cancels nothing
    function bit apb_write(longint now, int index, code_t wcode);
      entry_t value;
      if (decode(wcode, value) == ReadUncorrectable) return 1'b1;
      write(now, index, value);
      if (writeback_valid && writeback_index == index) begin
        writeback_valid = 1'b0;
        cancelled++;
      end
      return 1'b0;
    endfunction

    function void write_back(longint now);
      write(now, writeback_index, writeback_entry);
      writeback_valid = 1'b0;
      corrections++;
      pulses.push_back('{cycle: now, kind: PulseCorrected, index: writeback_index});
    endfunction

    function void scrub(longint now);
      void'(read(now, FromScrub, scrub_pointer));
      if (scrub_pointer == LutDepth - 1) begin
        pulses.push_back('{cycle: now, kind: PulseSweep, index: scrub_pointer});
        sweeps++;
      end
      scrub_pointer = (scrub_pointer + 1) % LutDepth;
    endfunction

    // outcomes of the reads FindDelay cycles ago, after this cycle's table access
    function void end_cycle(longint now);
      while (reads.size() != 0 && reads[0].cycle <= now - FindDelay) begin
        table_read_t item = reads.pop_front();
        if (item.cycle == now - FindDelay && item.outcome == ReadCorrected) begin
          if (writeback_at_start || written_cycle[item.index] >= now - 1) begin
            not_queued++;
          end else begin
            writeback_valid = 1'b1;
            writeback_index = item.index;
            writeback_entry = item.entry;
            queued++;
          end
        end
      end
    endfunction

    function int errors_left();
      int count = 0;
      foreach (table_code[i]) if (known[i] && has_error(table_code[i])) count++;
      return count;
    endfunction
  endclass

endpackage
