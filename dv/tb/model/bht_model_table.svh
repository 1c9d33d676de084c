// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
typedef enum int {
  BhtModelReaderLookup,
  BhtModelReaderScrub,
  BhtModelReaderApb
} bht_model_reader_e;

typedef enum int {
  BhtModelNoteRead,
  BhtModelNoteDrop,
  BhtModelNoteQueued,
  BhtModelNoteCorrection,
  BhtModelNoteWritebackDropped,
  BhtModelNoteSweep,
  BhtModelNoteWritebackCancelled,
  BhtModelNoteFindAfterApbWrite,
  BhtModelNoteFindAfterWriteback,
  BhtModelNoteFindSameEntry,
  BhtModelNoteFindOtherEntry,
  BhtModelNoteApbOverWriteback,
  BhtModelNoteApbOverScrub,
  BhtModelNoteWritebackOverScrub,
  BhtModelNoteApbWriteFailed,
  BhtModelNoteApbWriteRefused
} bht_model_note_e;

// cycle is the table cycle of the read or write the note belongs to, or the completion of a
// refused write
typedef struct {
  longint cycle;
  bht_model_note_e kind;
  int pair;
  int index;
  bht_model_reader_e reader;
  bht_model_ecc_e outcome;
} bht_model_note_t;

typedef struct {
  longint cycle;
  int pair;
  int index;
  bht_model_reader_e reader;
  bht_model_ecc_e outcome;
  bit [63:0] data;
} bht_model_read_t;

typedef struct {
  longint cycle;
  int pair;
  int index;
  bit writeback;
} bht_model_write_t;

// stored code words of the nine tables, with each pair's write-back, scrubber and the held
// apb table access
class bht_model_table;
  localparam int Pairs = 9;
  localparam int Entries = 256;

  bit [71:0] stored[Pairs][Entries];
  bit known[Pairs][Entries];
  longint last_access[Pairs][Entries];

  // pending write-back, eligible from cycle ready
  bit wb_valid[Pairs];
  int wb_index[Pairs];
  bit [71:0] wb_code[Pairs];
  bit wb_known[Pairs];
  longint wb_ready[Pairs];
  bit wb_clear[Pairs];

  int scrub_pointer[Pairs];

  // reads in the decoder and the writes of the last two cycles
  bht_model_read_t decoding[$];
  bht_model_write_t writes[$];

  // apb table access, from its first access cycle (-1 while a reset holds it) to completion
  bit apb_active;
  bit apb_write;
  int apb_pair;
  int apb_index;
  bit [71:0] apb_code;
  longint apb_first;
  longint apb_cycle;
  bht_model_ecc_e apb_outcome;
  bit [63:0] apb_data;

  bht_model_note_t notes[$];

  function new();
    foreach (known[p, i]) begin
      known[p][i] = 1'b0;
      last_access[p][i] = -100;
    end
    apb_active = 1'b0;
    reset();
  endfunction

  // a reset keeps the tables and a held access, and drops everything else
  function void reset();
    for (int p = 0; p < Pairs; p++) begin
      wb_valid[p] = 1'b0;
      wb_clear[p] = 1'b0;
      scrub_pointer[p] = 0;
    end
    decoding.delete();
    writes.delete();
    notes.delete();
    apb_first = -1;
    apb_cycle = -1;
  endfunction

  function void note(longint cycle, bht_model_note_e kind, int pair, int index,
                     bht_model_reader_e reader = BhtModelReaderLookup,
                     bht_model_ecc_e outcome = BhtModelEccClean);
    notes.push_back('{cycle: cycle, kind: kind, pair: pair, index: index, reader: reader,
                    outcome: outcome});
  endfunction

  function bht_model_read_t read(longint t, int pair, int index, bht_model_reader_e reader);
    bht_model_read_t r;
    r.cycle = t;
    r.pair = pair;
    r.index = index;
    r.reader = reader;
    last_access[pair][index] = t;
    if (known[pair][index]) r.outcome = bht_model_ecc::decode(stored[pair][index], r.data);
    else begin
      r.outcome = BhtModelEccUnknown;
      r.data = stored[pair][index][63:0];
    end
    decoding.push_back(r);
    if (reader == BhtModelReaderLookup && r.outcome == BhtModelEccUncorrectable)
      note(t, BhtModelNoteDrop, pair, index, reader, r.outcome);
    return r;
  endfunction

  function void write(longint t, int pair, int index, bit [71:0] code, bit is_known, bit writeback);
    stored[pair][index] = code;
    known[pair][index] = is_known;
    last_access[pair][index] = t;
    writes.push_back('{cycle: t, pair: pair, index: index, writeback: writeback});
  endfunction

  // a free cycle of every pair: the apb access, then the write-back, then a scrub read
  function void free_cycle(longint t, bit scrub_enable);
    bht_model_read_t r;
    bit [63:0] data;
    for (int p = 0; p < Pairs; p++) begin
      bit wants_wb = wb_valid[p] && wb_ready[p] <= t;
      if (apb_active && apb_cycle < 0 && apb_first >= 0 && t > apb_first && apb_pair == p) begin
        if (wants_wb) note(t, BhtModelNoteApbOverWriteback, p, wb_index[p]);
        if (scrub_enable) note(t, BhtModelNoteApbOverScrub, p, scrub_pointer[p]);
        apb_take(t);
      end else if (wants_wb) begin
        if (scrub_enable) note(t, BhtModelNoteWritebackOverScrub, p, scrub_pointer[p]);
        wb_clear[p] = 1'b1;
        if (bht_model_ecc::decode(wb_code[p], data) != BhtModelEccClean) begin
          note(t, BhtModelNoteWritebackDropped, p, wb_index[p]);
        end else begin
          write(t, p, wb_index[p], wb_code[p], wb_known[p], 1'b1);
          note(t, BhtModelNoteCorrection, p, wb_index[p]);
        end
      end else if (scrub_enable) begin
        r = read(t, p, scrub_pointer[p], BhtModelReaderScrub);
        if (scrub_pointer[p] == Entries - 1) note(t, BhtModelNoteSweep, p, scrub_pointer[p]);
        scrub_pointer[p] = (scrub_pointer[p] + 1) % Entries;
      end
    end
  endfunction

  // the held access takes table cycle t
  function void apb_take(longint t);
    bit [63:0] data;
    bht_model_read_t r;
    apb_cycle = t;
    if (!apb_write) begin
      r = read(t, apb_pair, apb_index, BhtModelReaderApb);
      apb_outcome = r.outcome;
      apb_data = r.data;
      return;
    end
    apb_outcome = bht_model_ecc::decode(apb_code, data);
    apb_data = data;
    if (apb_outcome == BhtModelEccUncorrectable) begin
      note(t, BhtModelNoteApbWriteFailed, apb_pair, apb_index);
      return;
    end
    write(t, apb_pair, apb_index, bht_model_ecc::encode(data), 1'b1, 1'b0);
    if (wb_valid[apb_pair] && wb_index[apb_pair] == apb_index) begin
      wb_clear[apb_pair] = 1'b1;
      note(t, BhtModelNoteWritebackCancelled, apb_pair, apb_index);
    end
  endfunction

  // outcomes of the reads of cycle t - 2, then the write-backs done in cycle t leave
  function void resolve(longint t);
    while (decoding.size() > 0 && decoding[0].cycle + 2 <= t) begin
      bht_model_read_t r = decoding.pop_front();
      int p = r.pair;
      note(r.cycle, BhtModelNoteRead, p, r.index, r.reader, r.outcome);
      if (r.outcome != BhtModelEccSingle) continue;
      if (wb_valid[p]) begin
        note(r.cycle,
             wb_index[p] == r.index ? BhtModelNoteFindSameEntry : BhtModelNoteFindOtherEntry, p,
             r.index, r.reader);
        continue;
      end
      begin
        int by = -1;
        foreach (writes[i]) begin
          if (writes[i].pair == p && writes[i].index == r.index &&
              writes[i].cycle >= r.cycle + 1 && writes[i].cycle <= r.cycle + 2)
            by = writes[i].writeback;
        end
        if (by >= 0) begin
          note(r.cycle, by ? BhtModelNoteFindAfterWriteback : BhtModelNoteFindAfterApbWrite, p,
               r.index, r.reader);
          continue;
        end
      end
      wb_valid[p] = 1'b1;
      wb_index[p] = r.index;
      wb_code[p]  = bht_model_ecc::encode(r.data);
      wb_known[p] = 1'b1;
      wb_ready[p] = r.cycle + 3;
      note(r.cycle, BhtModelNoteQueued, p, r.index, r.reader);
    end
    for (int p = 0; p < Pairs; p++) begin
      if (wb_clear[p]) wb_valid[p] = 1'b0;
      wb_clear[p] = 1'b0;
    end
    while (writes.size() > 0 && writes[0].cycle < t - 1) void'(writes.pop_front());
  endfunction

  function void flip(int pair, int index, bit [71:0] mask);
    stored[pair][index] ^= mask;
  endfunction

  // entry as software sees it, or unknown
  function bit entry_of(int pair, int index, output bit [63:0] data);
    bht_model_ecc_e outcome = bht_model_ecc::decode(stored[pair][index], data);
    return known[pair][index] && outcome != BhtModelEccUncorrectable;
  endfunction

  function bht_model_ecc_e outcome_of(int pair, int index);
    bit [63:0] data;
    if (!known[pair][index]) return BhtModelEccUnknown;
    return bht_model_ecc::decode(stored[pair][index], data);
  endfunction
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on UNUSEDSIGNAL
