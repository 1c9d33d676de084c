// size parameters, which a reduced build sets with +define+ (rtl/bht_reduced.f)
`ifndef BHT_STUBS_PER_FRAME
`define BHT_STUBS_PER_FRAME 16
`endif
`ifndef BHT_SKEW_BUDGET
`define BHT_SKEW_BUDGET 8
`endif
`ifndef BHT_SECTOR_FIFO_DEPTH
`define BHT_SECTOR_FIFO_DEPTH 108
`endif
`ifndef BHT_NUM_COLS
`define BHT_NUM_COLS 32
`endif
`ifndef BHT_NUM_ROWS
`define BHT_NUM_ROWS 32
`endif
`ifndef BHT_NUM_CANDS
`define BHT_NUM_CANDS 16
`endif
`ifndef BHT_NUM_VERTEX_BINS
`define BHT_NUM_VERTEX_BINS 256
`endif

package bht_pkg;

  // link and frame sizes
  parameter int unsigned NumLinks = 18;
  parameter int unsigned NumPairs = NumLinks / 2;
  parameter int unsigned StubsPerFrame = `BHT_STUBS_PER_FRAME;
  parameter int unsigned FrameWords = StubsPerFrame + 2;
  parameter int unsigned Period = 2 * FrameWords;
  parameter int unsigned StubCycles = 2 * StubsPerFrame;
  parameter int unsigned SkewBudget = `BHT_SKEW_BUDGET;
  parameter int unsigned ElasticDepth = SkewBudget / 2 + 2;
  parameter int unsigned WordWidth = 64;
  parameter int unsigned LinkIdWidth = 5;
  parameter int unsigned EventIdWidth = 16;
  parameter int unsigned SlotIndexWidth = $clog2(StubsPerFrame);
  parameter int unsigned ModuleIdWidth = 7;
  parameter int unsigned StripWidth = 10;
  parameter int unsigned StubColumnWidth = 5;
  parameter int unsigned BendWidth = 5;
  parameter int unsigned PhiPitchWidth = 8;
  parameter int unsigned ZPitchWidth = 6;
  parameter int unsigned BendScaleWidth = 6;

  // sectors and hough array
  parameter int unsigned NumPhiSectors = 2;
  parameter int unsigned NumEtaSectors = 4;
  parameter int unsigned NumSectors = NumPhiSectors * NumEtaSectors;
  parameter int unsigned SectorCap = 2 * Period;
  parameter int unsigned SectorFifoDepth = `BHT_SECTOR_FIFO_DEPTH;
  parameter int unsigned StoreSlots = 4;
  parameter int unsigned NumCols = `BHT_NUM_COLS;
  parameter int unsigned NumRows = `BHT_NUM_ROWS;
  parameter int unsigned NumLayers = 7;
  parameter int unsigned NumCands = `BHT_NUM_CANDS;
  parameter int unsigned StubsPerLayer = 2;
  parameter int unsigned CountMax = 7;

  // back end
  parameter int unsigned NumPipes = NumSectors / 2;
  parameter int unsigned NumOutLinks = 4;
  parameter int unsigned OutSlots = NumSectors * NumCands / NumOutLinks;
  parameter int unsigned OutFrameWords = OutSlots + 2;
  parameter int unsigned MaxTracks = NumSectors * NumCands;
  parameter int unsigned CounterWidth = 16;
  parameter int unsigned NumVertexBins = `BHT_NUM_VERTEX_BINS;
  parameter int unsigned NumWeights = 32;

  // fixed-point widths
  parameter int unsigned RadiusWidth = 12;
  parameter int unsigned PhiWidth = 14;
  parameter int unsigned LocalPhiWidth = PhiWidth + 1;
  parameter int unsigned ZWidth = 14;
  parameter int unsigned ColWidth = $clog2(NumCols);
  parameter int unsigned RowWidth = $clog2(NumRows);
  parameter int unsigned KWidth = 16;
  parameter int unsigned BinFracWidth = 12;
  parameter int unsigned BinWidth = RowWidth + BinFracWidth;
  parameter int unsigned ResidualWidth = BinFracWidth;
  parameter int unsigned QptWidth = 9;
  parameter int unsigned TrackPhiWidth = 16;
  parameter int unsigned TanlWidth = 12;
  parameter int unsigned TanlFrac = 9;
  parameter int unsigned Z0Width = 11;
  parameter int unsigned QualityWidth = 3;
  parameter int unsigned CountWidth = 3;
  parameter int unsigned RecipShift = 20;

  // regression numerators, determinant reciprocal and fit outputs
  parameter int unsigned FitNaWidth = 38;
  parameter int unsigned FitNbWidth = 27;
  parameter int unsigned FitNzWidth = 40;
  parameter int unsigned FitNtWidth = 29;
  parameter int unsigned FitDetRecipWidth = 25;
  parameter int unsigned FitPhiInterceptWidth = 16;
  parameter int unsigned FitPhiSlopeWidth = 16;
  parameter int unsigned FitZInterceptWidth = 18;
  parameter int unsigned FitZSlopeWidth = 17;

  // index widths derived from the sizes
  parameter int unsigned LayerIdWidth = $clog2(NumLayers);
  parameter int unsigned SectorIdWidth = $clog2(NumSectors);
  parameter int unsigned CandIndexWidth = $clog2(NumCands);
  parameter int unsigned WindowCycleWidth = $clog2(Period);
  parameter int unsigned SchedIndexWidth = $clog2(StoreSlots);
  parameter int unsigned StubStoreAddrWidth = $clog2(StoreSlots * Period);
  parameter int unsigned TruncCountWidth = $clog2(NumPairs + 1);
  parameter int unsigned MergeDropWidth = $clog2(NumOutLinks + 1);
  parameter int unsigned OutSlotIndexWidth = $clog2(OutSlots);
  parameter int unsigned LutPairWidth = $clog2(NumPairs);
  parameter int unsigned LutIndexWidth = ModuleIdWidth + 1;

  // table words with their check bits
  parameter int unsigned EccWidth = 8;
  parameter int unsigned CodeWidth = WordWidth + EccWidth;

  // output word fields
  parameter int unsigned VertexBinWidth = 8;
  parameter int unsigned VertexWindowWidth = 8;
  parameter int unsigned TrailerEventTracksWidth = 8;
  parameter int unsigned TrailerLinkTracksWidth = 6;

  // nominal layer radii, radius units
  parameter logic [NumLayers-1:0][RadiusWidth-1:0] LayerRadius = {
    12'd2160, 12'd1800, 12'd1440, 12'd1120, 12'd840, 12'd600, 12'd400
  };

  // control word kinds
  localparam logic [3:0] KindHeader = 4'hA;
  localparam logic [3:0] KindTrailer = 4'hC;

  // register map
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrBuild = 16'h0004;
  localparam logic [15:0] AddrCtrl = 16'h0008;
  localparam logic [15:0] AddrStatus = 16'h000C;
  localparam logic [15:0] AddrScrub = 16'h0010;
  localparam logic [15:0] AddrTableError = 16'h0014;
  localparam logic [15:0] AddrStageBase = 16'h0100;
  localparam logic [15:0] AddrActiveBase = 16'h0200;
  localparam logic [15:0] AddrLinkCountBase = 16'h0400;
  localparam logic [15:0] AddrTruncCountBase = 16'h0800;
  localparam logic [15:0] AddrOverflowCountBase = 16'h0820;
  localparam logic [15:0] AddrBendDropCount = 16'h0840;
  localparam logic [15:0] AddrFitRejectCount = 16'h0844;
  localparam logic [15:0] AddrOwnerDropCount = 16'h0848;
  localparam logic [15:0] AddrEventCount = 16'h084C;
  localparam logic [15:0] AddrResyncCount = 16'h0850;
  localparam logic [15:0] AddrLockCount = 16'h0854;
  localparam logic [15:0] AddrDupDropCount = 16'h0858;
  localparam logic [15:0] AddrCorrectionCount = 16'h085C;
  localparam logic [15:0] AddrUncorrectableCount = 16'h0860;
  localparam logic [15:0] AddrTableDropCount = 16'h0864;
  localparam logic [15:0] AddrSweepCount = 16'h0868;
  localparam logic [15:0] AddrUpsetCount = 16'h086C;
  localparam logic [15:0] AddrLutBase = 16'h4000;
  localparam logic [15:0] AddrLutPairStride = 16'h0800;
  localparam int unsigned NumStageWords = 16;
  localparam logic [31:0] IdValue = 32'h4248_5401;

  // per-link status
  typedef enum logic [2:0] {
    LinkGood = 3'd0,
    LinkMissing = 3'd1,
    LinkMisaligned = 3'd2,
    LinkTimeout = 3'd3,
    LinkFraming = 3'd4,
    LinkCrcError = 3'd5,
    LinkDisabled = 3'd6
  } link_status_e;

  localparam int unsigned NumErrorKinds = 5;

  // input link words
  typedef struct packed {
    logic [3:0] kind;
    logic [6:0] reserved_hi;
    logic [LinkIdWidth-1:0] link_id;
    logic [31:0] reserved_lo;
    logic [EventIdWidth-1:0] event_id;
  } header_word_t;

  typedef struct packed {
    logic [3:0]  kind;
    logic [27:0] reserved;
    logic [31:0] crc;
  } trailer_word_t;

  typedef struct packed {
    logic valid;
    logic [ModuleIdWidth-1:0] module_id;
    logic [StripWidth-1:0] strip;
    logic [StubColumnWidth-1:0] column;
    logic [BendWidth-1:0] bend;
    logic [35:0] reserved;
  } stub_word_t;

  // parsed word in the elastic buffer
  typedef struct packed {
    logic ctrl;
    logic is_header;
    logic is_trailer;
    logic crc_ok;
    logic [WordWidth-1:0] data;
  } rx_word_t;

  // aligned stub slot to the geometry unit
  typedef struct packed {
    logic slot;
    logic valid;
    logic [LinkIdWidth-1:0] link;
    logic [SlotIndexWidth-1:0] index;
    stub_word_t word;
  } lane_slot_t;

  // geometry lookup table entry
  typedef struct packed {
    logic enable;
    logic [LayerIdWidth-1:0] layer;
    logic [RadiusWidth-1:0] radius;
    logic [PhiWidth-1:0] phi_origin;
    logic [PhiPitchWidth-1:0] phi_pitch;
    logic [ZWidth-1:0] z_origin;
    logic [ZPitchWidth-1:0] z_pitch;
    logic [BendScaleWidth-1:0] bend_scale;
  } geom_entry_t;

  // stub in global coordinates
  typedef struct packed {
    logic valid;
    logic [LinkIdWidth-1:0] link;
    logic [SlotIndexWidth-1:0] index;
    logic [LayerIdWidth-1:0] layer;
    logic [RadiusWidth-1:0] radius;
    logic [PhiWidth-1:0] phi;
    logic signed [ZWidth-1:0] z;
    logic [ColWidth-1:0] col_lo;
    logic [ColWidth-1:0] col_hi;
  } geom_stub_t;

  // stub in a sector's local frame
  typedef struct packed {
    logic valid;
    logic [LinkIdWidth-1:0] link;
    logic [SlotIndexWidth-1:0] index;
    logic [LayerIdWidth-1:0] layer;
    logic [RadiusWidth-1:0] radius;
    logic signed [LocalPhiWidth-1:0] phi;
    logic signed [ZWidth-1:0] z;
    logic [ColWidth-1:0] col_lo;
    logic [ColWidth-1:0] col_hi;
  } sector_stub_t;

  // one column of a stub's bin function
  typedef struct packed {
    logic valid;
    logic [RowWidth-1:0] row;
    logic signed [ResidualWidth-1:0] residual;
  } col_bin_t;

  // hough bin
  typedef struct packed {
    logic [NumLayers-1:0]  mask;
    logic [CountWidth-1:0] count;
  } bin_t;

  // peak candidate
  typedef struct packed {
    logic valid;
    logic [RowWidth-1:0] row;
    logic [ColWidth-1:0] col;
    logic [NumLayers-1:0] mask;
    logic [CountWidth-1:0] count;
  } candidate_t;

  typedef struct packed {
    logic truncated;
    logic overflow;
  } sector_flags_t;

  // a stub's identity within its event, the same in every sector copy
  typedef struct packed {
    logic [LinkIdWidth-1:0] link;
    logic [SlotIndexWidth-1:0] index;
  } stub_id_t;

  // associated stub
  typedef struct packed {
    logic valid;
    logic signed [ResidualWidth-1:0] residual;
    logic signed [ZWidth-1:0] z;
    stub_id_t id;
  } assoc_stub_t;

  typedef struct packed {
    candidate_t bin;
    assoc_stub_t [NumLayers-1:0][StubsPerLayer-1:0] stubs;
  } assoc_cand_t;

  // fitted track
  typedef struct packed {
    logic valid;
    logic signed [QptWidth-1:0] qpt;
    logic signed [TrackPhiWidth-1:0] phi0;
    logic signed [TanlWidth-1:0] tanl;
    logic signed [Z0Width-1:0] z0;
    logic [NumLayers-1:0] mask;
    logic [QualityWidth-1:0] quality;
    logic [CountWidth-1:0] count;
  } track_t;

  // stub_id holds the stub used in each layer of the track's mask, zero elsewhere
  typedef struct packed {
    track_t track;
    stub_id_t [NumLayers-1:0] stub_id;
    logic [SectorIdWidth-1:0] sector;
    logic [CandIndexWidth-1:0] cand;
  } track_lane_t;

  // tracks that leave, in address order, to the vertex histogrammer
  typedef struct packed {
    logic valid;
    logic signed [QptWidth-1:0] qpt;
    logic signed [Z0Width-1:0] z0;
  } vertex_track_t;

  // vertex of one event, to egress
  typedef struct packed {
    logic found;
    logic [VertexBinWidth-1:0] bin;
    logic [VertexWindowWidth-1:0] window;
  } vertex_result_t;

  // fewest shared stubs of two duplicates, beside half the layers of the shorter track
  parameter int unsigned DupMinShared = 2;

  // output words
  typedef struct packed {
    logic [3:0] kind;
    logic [EventIdWidth-1:0] event_id;
    logic vertex_tagged;
    logic [VertexBinWidth-1:0] vertex_bin;
    logic [NumSectors-1:0] overflow;
    logic [NumSectors-1:0] truncated;
    logic resync;
    logic [NumLinks-1:0] link_error;
  } out_header_t;

  typedef struct packed {
    logic [3:0] kind;
    logic [10:0] reserved_hi;
    logic table_error;
    logic [TrailerEventTracksWidth-1:0] event_tracks;
    logic [1:0] reserved_mid;
    logic [TrailerLinkTracksWidth-1:0] link_tracks;
    logic [31:0] crc;
  } out_trailer_t;

  typedef struct packed {
    logic valid;
    logic signed [QptWidth-1:0] qpt;
    logic [PhiWidth-1:0] phi0;
    logic signed [TanlWidth-1:0] tanl;
    logic signed [Z0Width-1:0] z0;
    logic [NumLayers-1:0] mask;
    logic [QualityWidth-1:0] quality;
    logic vertex;
    logic [SectorIdWidth-1:0] sector;
    logic [CountWidth-1:0] count;
  } track_word_t;

  // committed configuration, one copy per event
  typedef struct packed {
    logic [NumLinks-1:0] link_enable;
    logic [KWidth-1:0] k_field;
    logic [7:0] bend_tol;
    logic [2:0] peak_threshold;
    logic [2:0] min_layers;
    logic [PhiWidth-1:0] phi_boundary;
    logic [11:0] phi_margin;
    logic [NumPhiSectors-1:0][PhiWidth-1:0] phi_origin;
    logic [NumEtaSectors-2:0][TanlWidth-1:0] eta_boundary;
    logic [11:0] eta_margin;
    logic [11:0] residual_cut;
    logic [11:0] chi2_cut;
    logic [15:0] qpt_gain;
    logic [VertexWindowWidth-1:0] vertex_window;
    logic [NumWeights-1:0][7:0] vertex_weight;
  } cfg_t;

  function automatic logic [NumWeights-1:0][7:0] default_weights();
    logic [NumWeights-1:0][7:0] table_r;
    for (int i = 0; i < NumWeights; i++) table_r[i] = 8'(NumWeights - i);
    return table_r;
  endfunction

  localparam cfg_t CfgReset = '{
      link_enable: '1,
      k_field: 16'd7000,
      bend_tol: 8'd32,
      peak_threshold: 3'd5,
      min_layers: 3'd4,
      phi_boundary: 14'd8192,
      phi_margin: 12'd512,
      phi_origin: {14'd12288, 14'd4096},
      eta_boundary: {12'sd512, 12'sd0, -12'sd512},
      eta_margin: 12'd64,
      residual_cut: 12'd1024,
      chi2_cut: 12'd4095,
      qpt_gain: 16'd2397,
      vertex_window: 8'd4,
      vertex_weight: default_weights()
  };

  // event record from the aligner
  typedef struct packed {
    logic [EventIdWidth-1:0] event_id;
    logic resync;
    link_status_e [NumLinks-1:0] link_status;
  } event_desc_t;

  // start of one unit's work on one event
  typedef struct packed {
    logic start;
    logic [SchedIndexWidth-1:0] index;
  } sched_t;

  // counter increments from the aligner, one per event
  typedef struct packed {
    logic [NumLinks-1:0][NumErrorKinds-1:0] link_error;
    logic event_done;
    logic resync;
    logic lock;
  } align_count_t;

  // per-event summary of the merged tracks
  typedef struct packed {
    logic [TrailerEventTracksWidth-1:0] event_tracks;
    logic [NumOutLinks-1:0][TrailerLinkTracksWidth-1:0] link_tracks;
    logic [NumSectors-1:0] truncated;
    logic [NumSectors-1:0] overflow;
  } merge_summary_t;

  // configuration access to a geometry table, the write data as a code word
  typedef struct packed {
    logic req;
    logic write;
    logic [LutPairWidth-1:0] pair;
    logic [LutIndexWidth-1:0] index;
    logic [CodeWidth-1:0] wcode;
  } lut_req_t;

  // table events of one pair, each a one-cycle pulse; index goes with uncorrectable
  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    logic [LutIndexWidth-1:0] index;
    logic drop;
    logic sweep;
  } geom_ecc_t;

  // schedule, cycles after the period start at the input pins
  localparam int unsigned LatAlignRead = 6;
  localparam int unsigned OfsLaneFirst = SkewBudget + 2 + LatAlignRead;
  localparam int unsigned LatGeom = 8;
  localparam int unsigned OfsDistIn = OfsLaneFirst + LatGeom;
  localparam int unsigned LatDistPop = 5;
  localparam int unsigned FillAnchor = StubCycles - (SectorCap + NumPairs - 1) / NumPairs;
  localparam int unsigned OfsFill = OfsDistIn + FillAnchor + LatDistPop;
  localparam int unsigned LatVote = 6;
  localparam int unsigned OfsScan = OfsFill + Period + LatVote;
  localparam int unsigned LatBin = 4;
  localparam int unsigned LatPeak = 8;
  localparam int unsigned OfsPeakDone = OfsScan + NumRows + LatPeak;
  localparam int unsigned OfsAssoc = OfsPeakDone + 2;
  localparam int unsigned LatAssoc = 8;
  localparam int unsigned OfsTrack = OfsAssoc + Period + LatAssoc;
  localparam int unsigned LatLine = 8;
  localparam int unsigned LatEstimator = 25;
  localparam int unsigned LatDedup = 0;
  localparam int unsigned LatVertex = 2;
  localparam int unsigned LatEgress = 2;
  // the trailer slot is read 2 (StubsPerFrame + 1) cycles after the header
  localparam int unsigned OfsDesc = SkewBudget + StubCycles + 2 + LatAlignRead;

  function automatic int unsigned track_latency(bit estimator);
    return estimator ? LatEstimator : LatLine;
  endfunction

  function automatic int unsigned ofs_merge(bit estimator);
    return OfsTrack + track_latency(estimator);
  endfunction

  function automatic int unsigned ofs_rank(bit estimator);
    return ofs_merge(estimator) + Period + LatDedup;
  endfunction

  function automatic int unsigned ofs_egress(bit estimator);
    return ofs_rank(estimator) + Period + LatVertex;
  endfunction

  function automatic int unsigned latency(bit estimator);
    return ofs_egress(estimator) + LatEgress + OutFrameWords - 1;
  endfunction

  // worst sector FIFO fill: the window drains the tail of one event while the
  // next event arrives from window cycle Period - FillAnchor at NumPairs per cycle
  function automatic int unsigned sector_fifo_bound();
    int unsigned worst;
    int unsigned tail;
    int unsigned head;
    worst = 0;
    for (int w = 0; w < Period; w++) begin
      tail = (SectorCap > 2 * w) ? SectorCap - 2 * w : 0;
      head = (w + FillAnchor >= Period) ? NumPairs * (w + FillAnchor - Period + 1) : 0;
      if (head > SectorCap) head = SectorCap;
      if (tail + head > worst) worst = tail + head;
    end
    return worst;
  endfunction

  localparam int unsigned SectorFifoBound = sector_fifo_bound();

  // crc-32, generator 0x04C11DB7, most significant bit first
  localparam logic [31:0] CrcPoly = 32'h04C1_1DB7;
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;

  // residues x^k mod G(x) for k = 0 .. 95
  function automatic logic [95:0][31:0] crc_residues();
    logic [95:0][31:0] table_r;
    logic [31:0] value;
    value = 32'h1;
    for (int k = 0; k < 96; k++) begin
      table_r[k] = value;
      value = {value[30:0], 1'b0} ^ (value[31] ? CrcPoly : 32'h0);
    end
    return table_r;
  endfunction

  localparam logic [95:0][31:0] CrcResidue = crc_residues();

  // state bit j maps to x^(j+64) and data bit i to x^(i+32)
  function automatic logic [31:0] crc32_update(logic [31:0] state, logic [63:0] data);
    logic [31:0] next;
    next = '0;
    for (int j = 0; j < 32; j++) begin
      if (state[j]) next ^= CrcResidue[j+64];
    end
    for (int i = 0; i < 64; i++) begin
      if (data[i]) next ^= CrcResidue[i+32];
    end
    return next;
  endfunction

  // reciprocal of the radius difference between two nominal layers
  function automatic logic [NumLayers-1:0][NumLayers-1:0][15:0] layer_pair_recip();
    logic [NumLayers-1:0][NumLayers-1:0][15:0] table_r;
    int unsigned diff;
    for (int i = 0; i < NumLayers; i++) begin
      for (int j = 0; j < NumLayers; j++) begin
        if (j > i) begin
          diff = int'(LayerRadius[j]) - int'(LayerRadius[i]);
          table_r[i][j] = 16'(((1 << (RecipShift + 1)) / diff + 1) / 2);
        end else begin
          table_r[i][j] = '0;
        end
      end
    end
    return table_r;
  endfunction

  localparam logic [NumLayers-1:0][NumLayers-1:0][15:0] LayerPairRecip = layer_pair_recip();

  // (72,64) Hsiao code: data bit i takes the i-th odd-weight column in
  // ascending order, the 56 of weight 3 first, then the first 8 of weight 5
  function automatic logic [WordWidth-1:0][EccWidth-1:0] ecc_columns();
    logic [WordWidth-1:0][EccWidth-1:0] table_r;
    int unsigned next;
    int unsigned ones;
    table_r = '0;
    next = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 2 ** EccWidth; value++) begin
        ones = 0;
        for (int bit_index = 0; bit_index < EccWidth; bit_index++) ones += (value >> bit_index) & 1;
        if (ones == weight && next < WordWidth) begin
          table_r[next] = EccWidth'(value);
          next++;
        end
      end
    end
    return table_r;
  endfunction

  localparam logic [WordWidth-1:0][EccWidth-1:0] EccColumn = ecc_columns();

  function automatic logic [EccWidth-1:0] ecc_check(logic [WordWidth-1:0] data);
    logic [EccWidth-1:0] check;
    check = '0;
    for (int i = 0; i < WordWidth; i++) begin
      if (data[i]) check ^= EccColumn[i];
    end
    return check;
  endfunction

  function automatic logic [2:0] popcount7(logic [NumLayers-1:0] mask);
    logic [2:0] sum;
    sum = '0;
    for (int i = 0; i < NumLayers; i++) sum += {2'b0, mask[i]};
    return sum;
  endfunction

  // routed stub, with its phi in the frame of each phi sector
  typedef struct packed {
    logic [LinkIdWidth-1:0] link;
    logic [SlotIndexWidth-1:0] index;
    logic [LayerIdWidth-1:0] layer;
    logic [RadiusWidth-1:0] radius;
    logic signed [ZWidth-1:0] z;
    logic [ColWidth-1:0] col_lo;
    logic [ColWidth-1:0] col_hi;
    logic [NumPhiSectors-1:0][LocalPhiWidth-1:0] phi_local;
  } dist_payload_t;

  // copy in a sector's intake FIFO, tagged with the schedule index of its event
  typedef struct packed {
    logic [SchedIndexWidth-1:0] tag;
    logic [LinkIdWidth-1:0] link;
    logic [SlotIndexWidth-1:0] index;
    logic [LayerIdWidth-1:0] layer;
    logic [RadiusWidth-1:0] radius;
    logic signed [LocalPhiWidth-1:0] phi;
    logic signed [ZWidth-1:0] z;
    logic [ColWidth-1:0] col_lo;
    logic [ColWidth-1:0] col_hi;
  } dist_entry_t;

  // sector bounds of an event, each widened by its margin
  typedef struct packed {
    logic signed [PhiWidth+1:0] phi_upper;
    logic signed [PhiWidth+1:0] phi_lower;
    logic [NumEtaSectors-2:0][TanlWidth+1:0] eta_lower;
    logic [NumEtaSectors-2:0][TanlWidth+1:0] eta_upper;
  } dist_bounds_t;

  // track in the merger buffers, the valid bit kept apart
  typedef struct packed {
    logic signed [QptWidth-1:0] qpt;
    logic signed [TrackPhiWidth-1:0] phi0;
    logic signed [TanlWidth-1:0] tanl;
    logic signed [Z0Width-1:0] z0;
    logic [NumLayers-1:0] mask;
    logic [QualityWidth-1:0] quality;
    logic [CountWidth-1:0] count;
  } merge_body_t;

  typedef struct packed {
    merge_body_t body;
    logic [SectorIdWidth-1:0] sector;
    logic [CandIndexWidth-1:0] cand;
  } merge_ranked_t;

  // how a three-copy register takes the reset
  typedef enum logic [1:0] {
    ResetAsync = 2'd0,
    ResetSync = 2'd1,
    ResetNone = 2'd2
  } reset_mode_e;

endpackage
