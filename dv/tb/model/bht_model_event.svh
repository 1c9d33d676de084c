// model arithmetic mixes int and longint on purpose, and class members defeat the usage check
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
typedef enum int {
  BhtModelGood,
  BhtModelMissing,
  BhtModelMisaligned,
  BhtModelTimeout,
  BhtModelFraming,
  BhtModelCrcError,
  BhtModelDisabled
} bht_model_status_e;

typedef enum int {
  BhtModelNoFault,
  BhtModelTimeoutFault,
  BhtModelFramingFault
} bht_model_fault_e;

// counter slots, from the link error counters up to the corrected upsets
localparam int BhtModelCounters = 118;

typedef struct {
  int phi;
  int radius;
  int z;
  int layer;
  int col_lo;
  int col_hi;
  int link;
  int slot;
} bht_model_copy_t;

// stub_id holds {link, slot index} per layer of the mask
typedef struct {
  int qpt;
  int phi0;
  int tanl;
  int z0;
  int mask;
  int quality;
  int count;
  int sector;
  int cand;
  bit primary;
  bit [6:0][8:0] stub_id;
} bht_model_track_t;

typedef enum int {
  BhtModelKept,
  BhtModelOwnershipDrop,
  BhtModelDuplicateRemoval
} bht_model_fate_e;

class bht_model_event;
  localparam int StubSlots = int'(bht_pkg::StubsPerFrame);
  localparam int OutWords = int'(bht_pkg::OutFrameWords);

  longint t0;
  bht_model_cfg cfg;
  bit first;
  bit id_decided;
  bit [15:0] event_id;
  bit resync;
  bit certain;
  longint done_cycle;

  // frame facts per link
  bit hdr_seen[18];
  bit [63:0] hdr[18];
  bht_model_fault_e fault[18];
  int fault_k[18];
  bit trailer_seen[18];
  bit [31:0] trailer_crc[18];
  bit [63:0] slot[18][StubSlots];

  // table lookups of the stub slots, in the cycles they read the table
  bit lookup_done[18][StubSlots];
  bht_model_ecc_e lookup_outcome[18][StubSlots];
  bit [63:0] lookup_entry[18][StubSlots];

  // results
  bht_model_status_e status[18];
  int increment[BhtModelCounters];
  int truncated[8];
  bit [7:0] truncated_flag;
  bit [7:0] overflow_flag;
  int track_count;
  int table_drops;
  bit table_error;
  bit [63:0] out_data[4][OutWords];

  // every fitted track in address order and what became of it
  bht_model_track_t fitted[$];
  bht_model_fate_e fate[$];

  function new(longint start, bht_model_cfg config_set, bit first_after_lock);
    t0 = start;
    cfg = config_set;
    first = first_after_lock;
    certain = 1'b1;
    foreach (lookup_done[link, k]) lookup_done[link][k] = 1'b0;
  endfunction

  function void start_frame(int link, bit [63:0] data);
    hdr_seen[link] = 1'b1;
    hdr[link] = data;
    fault[link] = BhtModelNoFault;
    fault_k[link] = 0;
    trailer_seen[link] = 1'b0;
    for (int k = 0; k < StubSlots; k++) slot[link][k] = '0;
  endfunction

  function bit header_matches(int link);
    return hdr[link][52:48] == 5'(link) && hdr[link][15:0] == event_id;
  endfunction

  function bit [31:0] frame_crc(int link);
    bit [31:0] crc;
    crc = bht_model_crc::add_word(32'hFFFF_FFFF, hdr[link]);
    for (int k = 0; k < StubSlots; k++) crc = bht_model_crc::add_word(crc, slot[link][k]);
    return crc;
  endfunction

  function void decide_status();
    for (int link = 0; link < 18; link++) begin
      if (!cfg.link_enable[link]) status[link] = BhtModelDisabled;
      else if (!hdr_seen[link]) status[link] = BhtModelMissing;
      else if (!header_matches(link)) status[link] = BhtModelMisaligned;
      else if (fault[link] == BhtModelTimeoutFault) status[link] = BhtModelTimeout;
      else if (fault[link] == BhtModelFramingFault) status[link] = BhtModelFraming;
      else if (!trailer_seen[link] || trailer_crc[link] != frame_crc(link))
        status[link] = BhtModelCrcError;
      else status[link] = BhtModelGood;
    end
  endfunction

  // stub slots 1 to StubSlots whose words take part in the event
  function bit slot_used(int link, int k);
    case (status[link])
      BhtModelGood, BhtModelCrcError: return 1'b1;
      BhtModelTimeout, BhtModelFraming: return k < fault_k[link];
      default: return 1'b0;
    endcase
  endfunction

endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
