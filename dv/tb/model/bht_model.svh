// model arithmetic mixes int and longint on purpose, and class members defeat the usage check
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
// verilator lint_off DECLFILENAME
// the model runs at the full size and at the reduced size of rtl/bht_reduced.f, told apart by
// the frame and array sizes only, so that every timing figure below stays the specification's
localparam bit ReducedSize = bht_pkg::StubsPerFrame == 6 && bht_pkg::NumCols == 8 &&
    bht_pkg::NumRows == 8 && bht_pkg::NumCands == 4;
localparam bit FullSize = bht_pkg::StubsPerFrame == 16 && bht_pkg::NumCols == 32 &&
    bht_pkg::NumRows == 32 && bht_pkg::NumCands == 16;

// latency L of the specification by size and build, typed here and never taken from the package
localparam int unsigned SpecLatencyFullEstimator = 315;
localparam int unsigned SpecLatencyFullLine = 298;
localparam int unsigned SpecLatencyReducedEstimator = 167;
localparam int unsigned SpecLatencyReducedLine = 150;

localparam int unsigned LatencyEstimator =
    ReducedSize ? SpecLatencyReducedEstimator : SpecLatencyFullEstimator;
localparam int unsigned LatencyLine = ReducedSize ? SpecLatencyReducedLine : SpecLatencyFullLine;

// skew budget D of the specification, as BUILD reports it
localparam int unsigned SpecSkewFull = 8;
localparam int unsigned SpecSkewReduced = 4;
localparam int unsigned SpecSkew = ReducedSize ? SpecSkewReduced : SpecSkewFull;

// event period and sector capacity, of the specification and of the reduced size
localparam int unsigned SpecPeriod = ReducedSize ? 16 : 36;
localparam int unsigned SpecSectorCap = ReducedSize ? 32 : 72;

// ID register and nominal layer radii in radius units
localparam bit [31:0] SpecIdValue = 32'h4248_5401;
localparam int SpecLayerRadius[7] = '{400, 600, 840, 1120, 1440, 1800, 2160};

// cycles from an event's header window end (T0 + D) to the first STATUS read that returns its ID
localparam int unsigned SpecStatusIdDelay = ReducedSize ? 21 : 41;

class bht_out_frame;
  int link;
  longint start_cycle;
  int words;
  bit [63:0] data[bht_pkg::OutFrameWords];
  longint t0;
  bit [15:0] event_id;
endclass

`include "model/bht_model_crc.svh"
`include "model/bht_model_cfg.svh"
`include "model/bht_model_lut.svh"
`include "model/bht_model_ecc.svh"
`include "model/bht_model_event.svh"
`include "model/bht_model_table.svh"
`include "model/bht_model_engine.svh"

typedef struct {
  longint cycle;
  int pair;
  int index;
  bit [63:0] value;
} bht_model_lut_write_t;

typedef struct {
  longint cycle;
  int link;
} bht_model_header_t;

typedef struct {
  longint cycle;
  bit [15:0] id;
} bht_model_status_id_t;

// increment of a table counter or of the corrected upsets, settled delay cycles after cycle
typedef struct {
  longint cycle;
  int index;
  int delay;
  bit certain;
} bht_model_item_t;

typedef struct {
  longint cycle;
  int pair;
  int index;
  bit certain;
} bht_model_find_t;

typedef struct {
  longint first;
  longint last;
} bht_model_window_t;

typedef enum int {
  BhtModelRegNone,
  BhtModelRegId,
  BhtModelRegBuild,
  BhtModelRegCtrl,
  BhtModelRegStatus,
  BhtModelRegScrub,
  BhtModelRegTableError,
  BhtModelRegStage,
  BhtModelRegActive,
  BhtModelRegCounter,
  BhtModelRegLutLow,
  BhtModelRegLutHigh
} bht_model_reg_e;

class bht_model;
  localparam int Skew = int'(SpecSkew);
  localparam int Period = int'(SpecPeriod);
  localparam int StubSlots = int'(bht_pkg::StubsPerFrame);
  localparam int OutWords = int'(bht_pkg::OutFrameWords);
  localparam int NumCounters = BhtModelCounters;
  localparam int CounterMax = 65535;

  // table counters and the corrected upsets
  localparam int CountCorrections = 113;
  localparam int CountUncorrectable = 114;
  localparam int CountTableDrops = 115;
  localparam int CountSweeps = 116;
  localparam int CountUpsets = 117;

  // first lookup after the period start, the busy cycles of an event and the delays after
  // which a table event or an upset is in a counter read
  localparam int LookupOffset = Skew + 8;
  localparam int LookupCycles = 2 * StubSlots;
  localparam int TableCountDelay = 12;
  localparam int UpsetCountDelay = 4;

  bit estimator_en;
  bit vertex_en;
  bht_model_engine engine;

  // time and reset
  longint now;
  bit started;
  bit in_reset;
  longint reset_end;

  // event timer
  bit locked;
  longint t_ready;
  longint next_t0;
  bit first_after_lock;
  longint lock_change;
  longint last_clear;
  longint last_end;
  longint table_last;
  longint unlock_at[$];
  bht_model_header_t headers[$];

  // registers
  bit [31:0] staging[16];
  bit [31:0] active[16];
  bit commit_pending;
  longint commit_cycle;
  bit [31:0] active_before_commit[16];
  bit [31:0] holding;
  bit holding_full;
  bit [15:0] prev_id;

  // STATUS.EVENT_ID and the IDs still on their way to it
  bit [15:0] status_id;
  bht_model_status_id_t status_queue[$];

  // a read whose outcome the specification leaves free also accepts this value
  bit read_alternative_valid;
  bit [31:0] read_alternative;

  // geometry tables, as stored and as the events see them
  bht_model_table table_state;
  bht_model_lut lut_event;
  bht_model_lut_write_t lut_queue[$];
  bht_model_event table_events[$];
  bit scrub_reg;
  bit scrub_effective;
  bht_model_item_t items[$];
  bht_model_find_t finds[$];
  bit [31:0] table_error;
  longint table_error_cycle;
  bit table_error_exact;
  bit table_unsure;
  int unknown_lookups;
  bit upset_noted[longint];
  bht_model_note_t table_log[$];
  bit keep_table_log;

  // the last table access, for the completion check
  bit table_access;
  longint table_cycle;
  longint table_done;
  bit write_refused;
  bit slverr_known;

  // events whose output frames are not compared
  bht_model_window_t tolerated[$];

  // counters, low and high bound
  int count_low[NumCounters];
  int count_high[NumCounters];

  // link receivers
  longint last_valid[18];
  bit in_frame[18];
  bht_model_event frame_event[18];
  int next_word[18];

  // events and output frames
  bht_model_event open_events[$];
  bht_model_event sent_events[$];
  bht_out_frame frames[$];
  bht_out_frame on_air[$];

  // computed events, kept for tests that look past the output words
  bit keep_history;
  bht_model_event history[$];

  function new(bit estimator, bit vertex);
    if (!FullSize && !ReducedSize)
      $fatal(1, "the model knows the latency of the full and the reduced size only");
    estimator_en = estimator;
    vertex_en = vertex;
    engine = new(estimator_en, vertex_en);
    table_state = new();
    lut_event = new();
    started = 1'b0;
    now = 0;
    lock_change = 0;
    last_clear = -1000;
    last_end = 0;
    reset_state();
    in_reset  = 1'b1;
    reset_end = 0;
  endfunction

  function int latency();
    return estimator_en ? LatencyEstimator : LatencyLine;
  endfunction

  static function bit [31:0] stage_reset(int index);
    case (index)
      0: return 32'h0003_FFFF;
      1: return 32'h4520_1B58;
      2: return 32'h0200_2000;
      3: return 32'h3000_1000;
      4: return 32'h0000_0E00;
      5: return 32'h0040_0200;
      6: return 32'h0FFF_0400;
      7: return 32'h0004_095D;
      default: begin
        bit [31:0] word;
        for (int n = 0; n < 4; n++) word[8*n+:8] = 8'(32 - 4 * (index - 8) - n);
        return word;
      end
    endcase
  endfunction

  static function bit [31:0] stage_mask(int index);
    case (index)
      0: return 32'h0003_FFFF;
      1: return 32'h77FF_FFFF;
      2: return 32'h0FFF_3FFF;
      3: return 32'h3FFF_3FFF;
      4, 5, 6: return 32'h0FFF_0FFF;
      7: return 32'h00FF_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function void reset_state();
    locked = 1'b0;
    unlock_at.delete();
    headers.delete();
    for (int i = 0; i < 16; i++) begin
      staging[i] = stage_reset(i);
      active[i]  = stage_reset(i);
    end
    commit_pending = 1'b0;
    commit_cycle = -1;
    holding = '0;
    holding_full = 1'b0;
    prev_id = '0;
    status_id = '0;
    status_queue.delete();
    flush_lut();
    for (int i = 0; i < NumCounters; i++) begin
      count_low[i]  = 0;
      count_high[i] = 0;
    end
    for (int link = 0; link < 18; link++) begin
      last_valid[link] = -10;
      in_frame[link] = 1'b0;
      frame_event[link] = null;
    end
    open_events.delete();
    sent_events.delete();
    table_events.delete();
    table_state.reset();
    scrub_reg = 1'b0;
    scrub_effective = 1'b0;
    items.delete();
    finds.delete();
    table_error = '0;
    table_error_cycle = -1;
    table_error_exact = 1'b1;
    table_unsure = 1'b0;
    upset_noted.delete();
  endfunction

  // cycle bookkeeping
  function void advance(longint cycle);
    if (!started) begin
      started = 1'b1;
      now = cycle - 1;
      last_end = cycle - 1;
    end
    while (now < cycle) begin
      now++;
      begin_cycle(now);
    end
  endfunction

  function void begin_cycle(longint cycle);
    while (unlock_at.size() > 0 && unlock_at[0] <= cycle) begin
      void'(unlock_at.pop_front());
      unlock(cycle);
    end
    while (status_queue.size() > 0 && status_queue[0].cycle <= cycle)
    status_id = status_queue.pop_front().id;
    if (in_reset) return;
    settle(cycle);
    scrub_effective = scrub_reg;
    foreach (open_events[i]) begin
      if (!open_events[i].id_decided && open_events[i].t0 + Skew < cycle) decide_id(open_events[i]);
    end
    if (locked && cycle == next_t0) period_start(cycle);
  endfunction

  function void period_start(longint cycle);
    bht_model_cfg   cfg;
    bht_model_event event_new;
    if (commit_pending) begin
      active_before_commit = active;
      active = staging;
      commit_pending = 1'b0;
      commit_cycle = cycle;
    end
    cfg = new(active);
    event_new = new(cycle, cfg, first_after_lock);
    first_after_lock = 1'b0;
    if (is_tolerated(cycle)) event_new.certain = 1'b0;
    open_events.push_back(event_new);
    table_events.push_back(event_new);
    next_t0 = cycle + Period;
  endfunction

  function void unlock(longint cycle);
    foreach (open_events[i]) begin
      bit maybe[NumCounters];
      foreach (maybe[j]) maybe[j] = 1'b0;
      mark_open(open_events[i], maybe);
      foreach (maybe[j]) if (maybe[j]) count_high[j] = CounterMax;
    end
    foreach (sent_events[i]) add_counts(sent_events[i], 1'b0);
    open_events.delete();
    sent_events.delete();
    locked  = 1'b0;
    t_ready = cycle + Skew;

    // lookups stop, and those near the re-lock may have their drops flushed
    table_events.delete();
    foreach (items[i])
    if (items[i].index == CountTableDrops && items[i].cycle >= cycle - TableCountDelay)
      items[i].certain = 1'b0;

    // dropped events whose ID has not reached STATUS never do
    while (status_queue.size() > 0 && status_queue[$].cycle > cycle) void'(status_queue.pop_back());
    lock_change = cycle;
    headers.delete();
    for (int link = 0; link < 18; link++) begin
      in_frame[link] = 1'b0;
      frame_event[link] = null;
    end
    flush_lut();
  endfunction

  // event id by majority of the accepted headers
  function void decide_id(bht_model_event ev);
    bit [15:0] ids[$];
    bit [15:0] id;
    bit found;
    int votes;
    for (int link = 0; link < 18; link++) begin
      if (ev.hdr_seen[link] && ev.hdr[link][52:48] == 5'(link)) ids.push_back(ev.hdr[link][15:0]);
    end
    found = 1'b0;
    id = '0;
    foreach (ids[i]) begin
      votes = 0;
      foreach (ids[j]) if (ids[j] == ids[i]) votes++;
      if (2 * votes > ids.size()) begin
        id = ids[i];
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      if (ev.first) id = ids.size() > 0 ? ids[0] : '0;
      else id = prev_id + 16'd1;
    end
    ev.resync = !ev.first && id != prev_id + 16'd1;
    ev.event_id = id;
    ev.id_decided = 1'b1;
    prev_id = id;
    status_queue.push_back('{cycle: ev.t0 + Skew + SpecStatusIdDelay, id: id});
  endfunction

  // timeouts and misaligned headers that have taken effect before this cycle
  function void catch_up(int link, longint cycle);
    bht_model_event ev;
    if (!in_frame[link]) return;
    ev = frame_event[link];
    if (cycle > ev.t0 + Skew && !ev.header_matches(link)) begin
      in_frame[link] = 1'b0;
      return;
    end
    if (ev.t0 + Skew + 2 * next_word[link] < cycle) begin
      ev.fault[link]   = BhtModelTimeoutFault;
      ev.fault_k[link] = next_word[link];
      in_frame[link]   = 1'b0;
    end
  endfunction

  function void check_lock(longint cycle);
    longint candidate;
    int offset;
    int window;
    int enabled;
    bit [17:0] seen[];
    candidate = cycle - 2 * Skew;
    while (headers.size() > 0 && headers[0].cycle < candidate - Skew) void'(headers.pop_front());
    if (candidate < t_ready || headers.size() == 0) return;
    seen = new[3 * Skew + 1];
    foreach (seen[i]) seen[i] = '0;
    foreach (headers[i]) begin
      offset = int'(headers[i].cycle - (candidate - Skew));
      if (offset >= 0 && offset <= 3 * Skew) seen[offset][headers[i].link] = 1'b1;
    end
    if (seen[Skew] == '0) return;
    window  = links_in_window(seen, Skew);
    enabled = $countones(active[0][17:0]);
    if (2 * window <= enabled) return;
    for (int i = 0; i < Skew; i++) begin
      if (seen[i] != '0 && candidate - Skew + i >= t_ready - Skew && links_in_window(
              seen, i
          ) >= window)
        return;
    end
    for (int i = Skew + 1; i <= 2 * Skew; i++) begin
      if (seen[i] != '0 && links_in_window(seen, i) > window) return;
    end

    locked = 1'b1;
    next_t0 = candidate + Period;
    first_after_lock = 1'b1;
    lock_change = cycle;
    headers.delete();
    bump(111, 1, now - last_clear >= 3 * Period);
  endfunction

  static function int links_in_window(bit [17:0] seen[], int offset);
    bit [17:0] links;
    links = '0;
    for (int i = offset; i <= offset + Skew; i++) links |= seen[i];
    return $countones(links);
  endfunction

  function void finalize(bht_model_event ev);
    bht_out_frame frame;
    for (int link = 0; link < 18; link++) begin
      if (in_frame[link] && frame_event[link] == ev) catch_up(link, ev.t0 + Skew + Period - 1);
    end
    while (lut_queue.size() > 0 && lut_queue[0].cycle <= ev.t0 + Skew + 8)
    apply_lut(lut_queue.pop_front());
    engine.run(ev, lut_event);
    ev.done_cycle = ev.t0 + latency();

    // a re-lock is under way, so the event is dropped
    if (unlock_at.size() > 0) begin
      add_counts(ev, 1'b0);
      return;
    end

    for (int out = 0; out < 4; out++) begin
      frame = new();
      frame.link = out;
      frame.start_cycle = ev.t0 + latency() - (OutWords - 1);
      frame.words = OutWords;
      frame.data = ev.out_data[out];
      frame.t0 = ev.t0;
      frame.event_id = ev.event_id;
      frames.push_back(frame);
    end
    sent_events.push_back(ev);
    if (keep_history) history.push_back(ev);
  endfunction

  function bht_model_event event_of(bit [15:0] event_id);
    for (int i = history.size() - 1; i >= 0; i--)
    if (history[i].event_id == event_id) return history[i];
    return null;
  endfunction

  // counters
  function void bump(int index, int amount, bit certain);
    if (certain)
      count_low[index] = count_low[index] + amount > CounterMax ? CounterMax :
                                                                             count_low[index] + amount;
    count_high[index] = count_high[index] + amount > CounterMax ? CounterMax :
                                                                  count_high[index] + amount;
  endfunction

  function void add_counts(bht_model_event ev, bit certain);
    for (int i = 0; i < NumCounters; i++) begin
      if (ev.increment[i] != 0) bump(i, ev.increment[i], certain && ev.certain);
    end
  endfunction

  // counters that an event not yet computed may still change
  static function void mark_open(bht_model_event ev, ref bit maybe[NumCounters]);
    maybe[109] = 1'b1;
    if (ev.cfg.link_enable == '0) return;
    for (int link = 0; link < 18; link++) begin
      if (ev.cfg.link_enable[link]) for (int k = 0; k < 5; k++) maybe[5*link+k] = 1'b1;
    end
    for (int i = 90; i <= 110; i++) maybe[i] = 1'b1;
    maybe[112] = 1'b1;
  endfunction

  function bit counter_pending(int index);
    bit maybe[NumCounters];
    foreach (maybe[i]) maybe[i] = 1'b0;
    foreach (open_events[i]) mark_open(open_events[i], maybe);
    foreach (sent_events[i]) if (sent_events[i].increment[index] != 0) maybe[index] = 1'b1;
    return maybe[index] || unlock_at.size() > 0;
  endfunction

  function void clear_counters();
    last_clear = now;
    if (now - lock_change < 3 * Period && locked) count_high[111] = 1;
    for (int i = 0; i < NumCounters; i++) begin
      count_low[i]  = 0;
      count_high[i] = 0;
    end
    foreach (open_events[i]) open_events[i].certain = 1'b0;
    foreach (sent_events[i]) sent_events[i].certain = 1'b0;

    // table increments and finds on their way to the registers may come before the clear
    foreach (items[i]) if (items[i].cycle < now) items[i].certain = 1'b0;
    foreach (finds[i]) if (finds[i].cycle < now) finds[i].certain = 1'b0;
    table_error = '0;
    table_error_cycle = -1;
    table_error_exact = 1'b1;
  endfunction

  // output frames cut from this cycle on
  function void cut_frames(longint cycle);
    bht_out_frame kept[$];
    foreach (frames[i]) begin
      if (frames[i].start_cycle >= cycle) continue;
      frames[i].words = cut_words(frames[i], cycle);
      kept.push_back(frames[i]);
    end
    frames = kept;
    foreach (on_air[i]) on_air[i].words = cut_words(on_air[i], cycle);
  endfunction

  // a frame cut by an earlier re-lock stays as short as that cut left it
  static function int cut_words(bht_out_frame frame, longint cycle);
    longint sent = cycle - frame.start_cycle;
    if (sent < 0) sent = 0;
    return sent < frame.words ? int'(sent) : frame.words;
  endfunction

  // geometry tables
  function void apply_lut(bht_model_lut_write_t write);
    lut_event.entry[write.pair][write.index] = write.value;
  endfunction

  function void flush_lut();
    while (lut_queue.size() > 0) apply_lut(lut_queue.pop_front());
  endfunction

  // inputs
  function void reset_assert(longint cycle);
    advance(cycle);
    if (in_reset) return;
    cut_frames(cycle);
    flush_lut();
    held_write_taken();
    reset_state();
    in_reset = 1'b1;
    lock_change = cycle;
  endfunction

  // A held high-word write that had its table cycle before the fall has written its entry, but its
  // transfer is refused after the reset and never reaches the lookup queue. The lookup copy takes
  // the entry here, because the reset clears the table cycle before the release.
  function void held_write_taken();
    if (!table_state.apb_active || !table_state.apb_write || table_state.apb_cycle < 0 ||
        table_state.apb_outcome == BhtModelEccUncorrectable)
      return;
    lut_event.entry[table_state.apb_pair][table_state.apb_index] = table_state.apb_data;
  endfunction

  // table cycles

  function void table_step(longint t);
    bht_model_event ev = null;
    while (table_events.size() > 0 && table_events[0].t0 + LookupOffset + LookupCycles <= t)
    void'(table_events.pop_front());
    if (table_events.size() > 0 && table_events[0].t0 + LookupOffset <= t) ev = table_events[0];
    if (ev != null) begin
      for (int pair = 0; pair < 9; pair++) lookup(ev, pair, int'(t - ev.t0 - LookupOffset), t);
    end else begin
      table_state.free_cycle(t, scrub_effective);
    end
    table_state.resolve(t);
    take_notes();
  endfunction

  // a lookup reads the table for a valid stub of a slot that its link's status lets through
  function bit stub_read(bht_model_event ev, int link, int k, longint t);
    if (!ev.cfg.link_enable[link] || !ev.hdr_seen[link]) return 1'b0;
    if (in_frame[link] && frame_event[link] == ev) catch_up(link, t);
    if (!ev.header_matches(link)) return 1'b0;
    if (ev.fault[link] != BhtModelNoFault && ev.fault_k[link] <= k) return 1'b0;
    return ev.slot[link][k-1][63];
  endfunction

  function void lookup(bht_model_event ev, int pair, int u, longint t);
    int member = u % 2;
    int k = u / 2 + 1;
    int link = 2 * pair + member;
    bht_model_read_t r;
    if (!stub_read(ev, link, k, t)) return;
    r = table_state.read(t, pair, 128 * member + int'(ev.slot[link][k-1][62:56]),
                         BhtModelReaderLookup);
    if (r.outcome == BhtModelEccUnknown) begin
      if (unknown_lookups == 0)
        $display(
            "model: lookup of pair %0d entry %0d at cycle %0d, never written, so its output is not predicted",
            pair,
            r.index,
            t
        );
      unknown_lookups++;
      return;
    end
    ev.lookup_done[link][k-1] = 1'b1;
    ev.lookup_outcome[link][k-1] = r.outcome;
    ev.lookup_entry[link][k-1] = r.data;
  endfunction

  function void take_notes();
    bht_model_note_t n;
    while (table_state.notes.size() > 0) begin
      n = table_state.notes.pop_front();
      case (n.kind)
        BhtModelNoteRead: begin
          if (n.outcome == BhtModelEccUncorrectable) begin
            add_item(CountUncorrectable, n.cycle, TableCountDelay);
            add_find(n.cycle, n.pair, n.index);
          end
          if (n.outcome == BhtModelEccUnknown) table_unsure = 1'b1;
        end
        BhtModelNoteDrop: add_item(CountTableDrops, n.cycle, TableCountDelay);
        BhtModelNoteCorrection: add_item(CountCorrections, n.cycle, TableCountDelay);
        BhtModelNoteSweep: add_item(CountSweeps, n.cycle, TableCountDelay);
        default: ;
      endcase
      if (keep_table_log && table_log.size() < 4096) table_log.push_back(n);
    end
  endfunction

  // an increment at cycle reaches the counter in one of the next delay cycles
  function void add_item(int index, longint cycle, int delay);
    if (in_reset || cycle < reset_end || last_clear >= cycle + delay) return;
    items.push_back('{cycle: cycle, index: index, delay: delay, certain: last_clear <= cycle});
  endfunction

  function void add_find(longint cycle, int pair, int index);
    if (in_reset || cycle < reset_end || last_clear >= cycle + TableCountDelay) return;
    finds.push_back('{cycle: cycle, pair: pair, index: index, certain: last_clear <= cycle});
  endfunction

  function void settle(longint cycle);
    bht_model_item_t kept [$];
    bht_model_find_t later[$];
    foreach (items[i]) begin
      if (items[i].cycle + items[i].delay <= cycle) bump(items[i].index, 1, items[i].certain);
      else kept.push_back(items[i]);
    end
    items = kept;

    // of finds in one cycle the lowest pair is kept
    foreach (finds[i]) begin
      if (finds[i].cycle + TableCountDelay > cycle) begin
        later.push_back(finds[i]);
        continue;
      end
      if (finds[i].cycle == table_error_cycle && int'(table_error[11:8]) < finds[i].pair) continue;
      table_error = {1'b1, 19'b0, 4'(finds[i].pair), 8'(finds[i].index)};
      table_error_cycle = finds[i].cycle;
      table_error_exact = finds[i].certain;
    end
    finds = later;
  endfunction

  function void table_counter(int index, longint cycle, output bit [31:0] rdata, output bit exact);
    int high = count_high[index];
    foreach (items[i]) if (items[i].index == index && items[i].cycle < cycle) high++;
    if (high > CounterMax) high = CounterMax;
    rdata = 32'(count_low[index]);
    exact = count_low[index] == high && (index == CountUpsets || !table_unsure);
  endfunction

  function bit table_error_known(longint cycle);
    foreach (finds[i]) if (finds[i].cycle < cycle) return 1'b0;
    return table_error_exact && !table_unsure;
  endfunction

  // testbench hooks

  // a table access enters its first access cycle
  function void apb_begin(longint cycle, bit write, bit [15:0] addr, bit [31:0] wdata,
                          bit [3:0] strb);
    bht_model_reg_e kind;
    int index;
    advance(cycle);
    kind = decode({addr[15:2], 2'b00}, index);
    if (!(kind == BhtModelRegLutHigh && write && strb == 4'hF && holding_full) &&
        !(kind inside {BhtModelRegLutLow, BhtModelRegLutHigh} && !write))
      return;
    table_state.apb_active = 1'b1;
    table_state.apb_write  = write;
    table_state.apb_pair   = index / 256;
    table_state.apb_index  = index % 256;
    table_state.apb_code   = bht_model_ecc::encode({wdata, holding});
    table_state.apb_cycle  = -1;
    table_state.apb_first  = in_reset ? -1 : (cycle < reset_end ? reset_end : cycle);
  endfunction

  // the master has abandoned the held table access in reset
  function void apb_drop();
    table_state.apb_active = 1'b0;
  endfunction

  // the stored word of an entry that a reset left holding either of two words, as read from the
  // table by the test
  function void table_settle(int pair, int index, bit [71:0] code);
    bit [63:0] data;
    table_state.stored[pair][index] = code;
    table_state.known[pair][index]  = 1'b1;
    void'(bht_model_ecc::decode(code, data));
    lut_event.entry[pair][index] = data;
  endfunction

  // bits inverted in the stored word of an entry after this cycle's table access
  function void table_flip(longint cycle, int pair, int index, bit [71:0] mask);
    advance(cycle);
    table_state.flip(pair, index, mask);
  endfunction

  // bits inverted in the code word of the held apb table write, or of a pair's write-back
  function void request_flip(bit [71:0] mask);
    if (table_state.apb_active) table_state.apb_code ^= mask;
  endfunction

  function void writeback_flip(int pair, bit [71:0] mask);
    if (table_state.wb_valid[pair]) table_state.wb_code[pair] ^= mask;
  endfunction

  // one copy of a protected register differs from the others in this cycle
  function void note_upset(longint cycle);
    advance(cycle);
    if (in_reset || upset_noted.exists(cycle)) return;
    upset_noted[cycle] = 1'b1;
    add_item(CountUpsets, cycle, UpsetCountDelay);
  endfunction

  // events with their period start in the window leave uncompared and counted as uncertain
  function void tolerate(longint first, longint last);
    tolerated.push_back('{first: first, last: last});
    foreach (open_events[i]) if (is_tolerated(open_events[i].t0)) open_events[i].certain = 1'b0;
    foreach (sent_events[i]) if (is_tolerated(sent_events[i].t0)) sent_events[i].certain = 1'b0;
  endfunction

  function bit is_tolerated(longint t0);
    foreach (tolerated[i]) if (t0 >= tolerated[i].first && t0 <= tolerated[i].last) return 1'b1;
    return 1'b0;
  endfunction

  function void reset_release(longint cycle);
    advance(cycle);
    in_reset = 1'b0;
    reset_end = cycle + 2;
    t_ready = reset_end + Skew;
    lock_change = cycle;
    table_last = reset_end - 1;

    // A held table access starts again in the first cycle out of reset. A held high-word write
    // finds the holding register empty there and is refused without a table cycle.
    if (table_state.apb_active) begin
      if (table_state.apb_write) table_state.apb_active = 1'b0;
      table_state.apb_first = reset_end;
      table_state.apb_cycle = -1;
    end
  endfunction

  function void link_word(int link, longint cycle, bit ctrl, bit [63:0] data);
    bht_model_event ev;
    bit is_header;
    int k;
    advance(cycle);
    if (in_reset || cycle < reset_end) return;

    // one word every other cycle
    if (last_valid[link] == cycle - 1) begin
      last_valid[link] = cycle;
      return;
    end
    last_valid[link] = cycle;

    is_header = ctrl && data[63:60] == 4'hA;
    if (!locked && is_header && cycle >= t_ready - Skew && active[0][link])
      headers.push_back('{cycle: cycle, link: link});

    catch_up(link, cycle);
    if (!in_frame[link]) begin
      if (is_header && locked && open_events.size() > 0) begin
        ev = open_events[open_events.size()-1];
        if (cycle <= ev.t0 + Skew && ev.cfg.link_enable[link] && !ev.hdr_seen[link]) begin
          ev.start_frame(link, data);
          in_frame[link] = 1'b1;
          frame_event[link] = ev;
          next_word[link] = 1;
        end
      end
      return;
    end

    ev = frame_event[link];
    k  = next_word[link];
    if (k <= StubSlots) begin
      if (ctrl) begin
        ev.fault[link]   = BhtModelFramingFault;
        ev.fault_k[link] = k;
        in_frame[link]   = 1'b0;
      end else begin
        ev.slot[link][k-1] = data;
        next_word[link] = k + 1;
      end
    end else begin
      if (ctrl && data[63:60] == 4'hC) begin
        ev.trailer_seen[link] = 1'b1;
        ev.trailer_crc[link]  = data[31:0];
      end else begin
        ev.fault[link]   = BhtModelFramingFault;
        ev.fault_k[link] = StubSlots + 1;
      end
      in_frame[link] = 1'b0;
    end
  endfunction

  static function int counter_index(bit [15:0] addr);
    int offset;
    if (addr >= 16'h0400 && addr < 16'h0400 + 18 * 32) begin
      offset = int'(addr - 16'h0400);
      if ((offset % 32) / 4 < 5) return 5 * (offset / 32) + (offset % 32) / 4;
      return -1;
    end
    if (addr >= 16'h0800 && addr <= 16'h086C) return 90 + int'(addr - 16'h0800) / 4;
    return -1;
  endfunction

  function bht_model_reg_e decode(bit [15:0] addr, output int index);
    index = 0;
    if (addr == 16'h0000) return BhtModelRegId;
    if (addr == 16'h0004) return BhtModelRegBuild;
    if (addr == 16'h0008) return BhtModelRegCtrl;
    if (addr == 16'h000C) return BhtModelRegStatus;
    if (addr == 16'h0010) return BhtModelRegScrub;
    if (addr == 16'h0014) return BhtModelRegTableError;
    if (addr >= 16'h0100 && addr <= 16'h013C) begin
      index = int'(addr - 16'h0100) / 4;
      return BhtModelRegStage;
    end
    if (addr >= 16'h0200 && addr <= 16'h023C) begin
      index = int'(addr - 16'h0200) / 4;
      return BhtModelRegActive;
    end
    index = counter_index(addr);
    if (index >= 0) return BhtModelRegCounter;
    if (addr >= 16'h4000 && addr < 16'h4000 + 9 * 16'h0800) begin
      index = int'(addr - 16'h4000) / 8;
      return addr[2] ? BhtModelRegLutHigh : BhtModelRegLutLow;
    end
    return BhtModelRegNone;
  endfunction

  function void apb_access(longint cycle, bit write, bit [15:0] addr, bit [31:0] wdata,
                           bit [3:0] strb, output bit [31:0] rdata, output bit slverr,
                           output bit exact);
    bht_model_reg_e kind;
    bit [15:0] word_addr;
    int index;
    int pair;
    int entry;
    advance(cycle);
    rdata = '0;
    slverr = 1'b0;
    exact = 1'b1;
    slverr_known = 1'b1;
    table_access = 1'b0;
    write_refused = 1'b0;
    read_alternative_valid = 1'b0;
    read_alternative = '0;
    word_addr = {addr[15:2], 2'b00};
    kind = decode(word_addr, index);
    pair = index / 256;
    entry = index % 256;
    if (kind == BhtModelRegNone) begin
      slverr = 1'b1;
      return;
    end

    // high word with no low word since the reset
    if (kind == BhtModelRegLutHigh && write && strb == 4'hF && !holding_full) begin
      table_state.note(cycle, BhtModelNoteApbWriteRefused, pair, entry);
      write_refused = 1'b1;
      slverr = 1'b1;
      return;
    end

    // a table access took its table cycle before now, or takes it now when its start was not seen
    if (kind == BhtModelRegLutHigh && write && strb == 4'hF ||
        kind inside {BhtModelRegLutLow, BhtModelRegLutHigh} && !write) begin
      if (!table_state.apb_active) apb_begin(cycle, write, addr, wdata, strb);
      if (table_state.apb_cycle < 0) table_state.apb_take(cycle);
      table_state.apb_active = 1'b0;
      table_access = 1'b1;
      table_cycle = table_state.apb_cycle;
      table_done = table_cycle + (write ? 1 : 3);
      if (write && table_state.apb_outcome == BhtModelEccUncorrectable) begin
        slverr = 1'b1;
        return;
      end
      if (!write) begin
        case (table_state.apb_outcome)
          BhtModelEccUncorrectable: slverr = 1'b1;
          BhtModelEccUnknown: begin
            exact = 1'b0;
            slverr_known = 1'b0;
          end
          default:
          rdata = kind == BhtModelRegLutHigh ? table_state.apb_data[63:32] :
                                               table_state.apb_data[31:0];
        endcase
        return;
      end
    end

    if (write) begin
      if (strb != 4'hF || !(kind inside {BhtModelRegCtrl, BhtModelRegStage, BhtModelRegLutLow,
                                         BhtModelRegLutHigh, BhtModelRegScrub})) begin
        slverr = 1'b1;
        return;
      end
      case (kind)
        BhtModelRegCtrl: begin
          if (wdata[0]) begin
            if (locked) commit_pending = 1'b1;
            else active = staging;
          end
          if (wdata[1]) begin
            cut_frames(cycle + 3);
            unlock_at.push_back(cycle + 3);
          end
          if (wdata[2]) clear_counters();
        end
        BhtModelRegStage: staging[index] = wdata & stage_mask(index);
        BhtModelRegScrub: scrub_reg = wdata[0];
        BhtModelRegLutLow: begin
          holding = wdata;
          holding_full = 1'b1;
        end
        BhtModelRegLutHigh: begin
          if (locked)
            lut_queue.push_back('{cycle: cycle, pair: pair, index: entry,
                                value: {wdata, holding}});
          else lut_event.entry[pair][entry] = {wdata, holding};
        end
        default: ;
      endcase
      return;
    end

    case (kind)
      BhtModelRegId: rdata = SpecIdValue;
      BhtModelRegBuild: rdata = {16'(latency()), 8'(SpecSkew), 6'b0, vertex_en, estimator_en};
      BhtModelRegCtrl: rdata = '0;

      // a read in the cycle a commit takes effect may still see it pending
      BhtModelRegStatus: begin
        rdata = {status_id, 14'b0, commit_pending, locked};
        if (commit_cycle == cycle) begin
          read_alternative_valid = 1'b1;
          read_alternative = rdata | 32'h2;
        end
      end
      BhtModelRegScrub: rdata = {31'b0, scrub_reg};
      BhtModelRegTableError: begin
        rdata = table_error;
        exact = table_error_known(cycle);
      end
      BhtModelRegStage: rdata = staging[index];
      BhtModelRegActive: begin
        rdata = active[index];
        if (commit_cycle == cycle) begin
          read_alternative_valid = 1'b1;
          read_alternative = active_before_commit[index];
        end
      end
      BhtModelRegCounter: begin
        if (index >= CountCorrections) table_counter(index, cycle, rdata, exact);
        else begin
          rdata = 32'(count_low[index]);
          exact = !counter_pending(index) && cycle - lock_change >= 3 * Period &&
              count_low[index] == count_high[index];
        end
      end
      default: ;
    endcase
  endfunction

  function void end_cycle(longint cycle);
    advance(cycle);
    if (in_reset) begin
      last_end = cycle;
      return;
    end

    // lock decisions of cycles without an end_cycle call are taken late
    for (longint missed = last_end + 1; missed <= cycle; missed++) begin
      if (!locked && missed >= reset_end) check_lock(missed);
    end
    last_end = cycle;
    for (longint t = table_last + 1; t <= cycle; t++) if (t >= reset_end) table_step(t);
    table_last = cycle;

    // an event is computed once its last lookup has read the table
    while (open_events.size() > 0 && open_events[0].t0 + LookupOffset + LookupCycles - 1 <= cycle)
    finalize(open_events.pop_front());
    while (sent_events.size() > 0 && sent_events[0].done_cycle <= cycle)
    add_counts(sent_events.pop_front(), 1'b1);
    while (on_air.size() > 0 && on_air[0].start_cycle + OutWords <= cycle)
    void'(on_air.pop_front());
    if (!locked) flush_lut();
  endfunction

  // outputs
  function bit pop_frame(output bht_out_frame f);
    if (frames.size() == 0) begin
      f = null;
      return 1'b0;
    end
    f = frames.pop_front();
    on_air.push_back(f);
    return 1'b1;
  endfunction

  function int unsigned counter(bit [15:0] addr);
    int index;
    index = counter_index({addr[15:2], 2'b00});
    return index < 0 ? 0 : count_low[index];
  endfunction

endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
// verilator lint_on DECLFILENAME
