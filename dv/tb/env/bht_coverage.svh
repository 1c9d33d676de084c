// model arithmetic mixes int and longint, as in the model it mirrors, and the usage check does
// not see the covergroups read the sampled values
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
typedef enum int {
  CoverDupSameSector,
  CoverDupPhi,
  CoverDupEta,
  CoverDupDiagonal,
  CoverDupCorner
} cover_dup_e;

typedef enum int {
  CoverRejectLayers,
  CoverRejectResidual,
  CoverRejectChi2
} cover_reject_e;

// protected groups of state, as the upset tests name them
typedef enum int {
  CoverUpsetStaging,
  CoverUpsetActive,
  CoverUpsetCommitPending,
  CoverUpsetScrubEnable,
  CoverUpsetHold,
  CoverUpsetTableRequest,
  CoverUpsetWriteBack,
  CoverUpsetTimer,
  CoverUpsetSchedule,
  CoverUpsetFifoPointers,
  CoverUpsetResetChains
} cover_upset_e;

// functional coverage of the top-level testbench, from the pins, the generator and the model
class bht_coverage;
  bht_model model;
  bit estimator_en;
  bit vertex_en;
  bht_model_engine scan;

  // sampled values
  int fault_kind;
  int fault_shift;
  int link_status;
  int sector;
  int truncated_copies;
  int peak_count;
  int plateau_size;
  int plateau_peaks;
  int dup_kind;
  int fate;
  int reject;
  int vertex_distance;
  int vertex_bin;
  int track_count;
  bit resync;
  int ctrl_action;
  bit traffic;
  int phase;
  bit consecutive;
  bit lut_traffic;
  int saturated;
  bit reset_input;
  bit reset_output;
  bit reset_pipeline;
  int reset_phase;
  int reset_length;
  int first_access;
  bit first_header;
  int table_reader;
  int table_outcome;
  int table_collision;
  int flip_bits;
  bit flip_check;
  int upset_group;

  // bookkeeping
  longint last_t0 = -1;
  longint last_commit_period = -1000;
  longint reset_start;
  bit tx_active;
  bit rx_active;
  bit rx_before;

  covergroup cg_link;
    cp_fault: coverpoint fault_kind {
      bins crc = {FaultCrc};
      bins missing = {FaultMissing};
      bins misaligned = {FaultMisaligned};
      bins link_id = {FaultLinkId};
      bins timeout = {FaultTimeout};
      bins framing_ctrl = {FaultFramingCtrl};
      bins framing_trailer = {FaultFramingTrailer};
    }
    cp_shift: coverpoint fault_shift {
      bins early = {[-100 : -1]};
      bins late_inside = {[1 : Skew]};
      bins late_outside = {[Skew + 1 : 100]};
    }
  endgroup

  covergroup cg_status;
    cp_status: coverpoint link_status {
      bins good = {BhtModelGood};
      bins missing = {BhtModelMissing};
      bins misaligned = {BhtModelMisaligned};
      bins timeout = {BhtModelTimeout};
      bins framing = {BhtModelFraming};
      bins crc_error = {BhtModelCrcError};
      bins disabled = {BhtModelDisabled};
    }
  endgroup

  covergroup cg_event;
    cp_resync: coverpoint resync {bins resync = {1};}
    cp_tracks: coverpoint track_count {
      bins none = {0};
      bins some = {[1 : 31]};
      bins many = {[32 : 127]};
      bins full = {128};
    }
  endgroup

  covergroup cg_truncation;
    cp_sector: coverpoint sector {bins sector[] = {[0 : 7]};}
    cp_copies: coverpoint truncated_copies {
      bins one = {1};
      bins several = {[2 : 71]};
      bins many = {[72 : $]};
    }
  endgroup

  covergroup cg_peaks;
    cp_peaks: coverpoint peak_count {
      bins none = {0};
      bins some = {[1 : 15]};
      bins full = {16};
      bins overflow = {[17 : $]};
    }
  endgroup

  covergroup cg_plateau;
    cp_size: coverpoint plateau_size {
      bins two = {2};
      bins three_four = {[3 : 4]};
      bins five_up = {[5 : $]};
    }
    cp_peaks: coverpoint plateau_peaks {
      bins one = {1};
      bins several = {[2 : $]};
    }
  endgroup

  covergroup cg_duplicate;
    cp_kind: coverpoint dup_kind {
      bins same_sector = {CoverDupSameSector};
      bins phi = {CoverDupPhi};
      bins eta = {CoverDupEta};
      bins diagonal = {CoverDupDiagonal};
      bins corner = {CoverDupCorner};
    }
  endgroup

  covergroup cg_fate;
    cp_fate: coverpoint fate {
      bins kept = {BhtModelKept};
      bins ownership_drop = {BhtModelOwnershipDrop};
      bins duplicate_removal = {BhtModelDuplicateRemoval};
    }
  endgroup

  covergroup cg_reject;
    cp_reason: coverpoint reject {
      bins layers = {CoverRejectLayers};
      bins residual = {CoverRejectResidual};
      bins chi2 = {CoverRejectChi2};
    }
  endgroup

  covergroup cg_vertex;
    cp_distance: coverpoint vertex_distance {
      bins in_window = {[-1000 : -1]};
      bins at_window = {0};
      bins one_past = {1};
      bins beyond = {[2 : 1000]};
    }
    cp_bin: coverpoint vertex_bin {
      bins lowest = {0};
      bins middle = {[1 : 253]};
      bins highest = {254};
    }
  endgroup

  covergroup cg_control;
    cp_action: coverpoint ctrl_action {
      bins commit = {0};
      bins relock = {1};
      bins clear = {2};
    }
    cp_traffic: coverpoint traffic {
      bins idle = {0};
      bins busy = {1};
    }
    x_action_traffic: cross cp_action, cp_traffic;
  endgroup

  covergroup cg_commit;
    cp_phase: coverpoint phase {
      bins first = {0};
      bins early = {[1 : 11]};
      bins middle = {[12 : 23]};
      bins late = {[24 : 34]};
      bins last = {35};
    }
    cp_consecutive: coverpoint consecutive {bins consecutive = {1};}
  endgroup

  covergroup cg_table;
    cp_traffic: coverpoint lut_traffic {
      bins idle = {0};
      bins busy = {1};
    }
  endgroup

  covergroup cg_saturation;
    cp_counter: coverpoint saturated {
      bins bend_drop = {106};
      bins duplicate = {112};
    }
  endgroup

  covergroup cg_reset;
    cp_input: coverpoint reset_input {
      bins quiet = {0};
      bins frames_in = {1};
    }
    cp_output: coverpoint reset_output {
      bins quiet = {0};
      bins frames_out = {1};
    }
    cp_pipeline: coverpoint reset_pipeline {
      bins empty = {0};
      bins events = {1};
    }
    cp_phase: coverpoint reset_phase {
      bins early = {[0 : 11]};
      bins middle = {[12 : 23]};
      bins late = {[24 : 35]};
    }
    cp_length: coverpoint reset_length {
      bins one = {1};
      bins short = {[2 : 6]};
      bins long = {[7 : $]};
    }
  endgroup

  covergroup cg_first_cycle;
    cp_access: coverpoint first_access {
      bins read = {0};
      bins write = {1};
    }
  endgroup

  covergroup cg_first_header;
    cp_header: coverpoint first_header {bins header = {1};}
  endgroup

  covergroup cg_table_read;
    cp_reader: coverpoint table_reader {
      bins lookup = {BhtModelReaderLookup};
      bins scrub = {BhtModelReaderScrub};
      bins apb = {BhtModelReaderApb};
    }
    cp_outcome: coverpoint table_outcome {
      bins clean = {BhtModelEccClean};
      bins single = {BhtModelEccSingle};
      bins uncorrectable = {BhtModelEccUncorrectable};
    }
    x_reader_outcome: cross cp_reader, cp_outcome;
  endgroup

  covergroup cg_table_collision;
    cp_case: coverpoint table_collision {
      bins apb_write_cancels_write_back = {BhtModelNoteWritebackCancelled};
      bins apb_write_after_read = {BhtModelNoteFindAfterApbWrite};
      bins apb_over_write_back = {BhtModelNoteApbOverWriteback};
      bins apb_over_scrub = {BhtModelNoteApbOverScrub};
      bins write_back_over_scrub = {BhtModelNoteWritebackOverScrub};
      bins second_find = {BhtModelNoteFindSameEntry};
      bins find_before_write_back = {BhtModelNoteFindAfterWriteback};
      bins find_while_other_pending = {BhtModelNoteFindOtherEntry};
      bins write_back_dropped = {BhtModelNoteWritebackDropped};
      bins apb_write_failed = {BhtModelNoteApbWriteFailed};
      bins apb_write_without_low_word = {BhtModelNoteApbWriteRefused};
    }
  endgroup

  covergroup cg_table_flip;
    cp_bits: coverpoint flip_bits {
      bins single = {1};
      bins double = {2};
    }
    cp_check: coverpoint flip_check {
      bins entry = {0};
      bins check_bits = {1};
    }
    x_bits_check: cross cp_bits, cp_check;
  endgroup

  covergroup cg_upset;
    cp_group: coverpoint upset_group {
      bins staging = {CoverUpsetStaging};
      bins active = {CoverUpsetActive};
      bins commit_pending = {CoverUpsetCommitPending};
      bins scrub_enable = {CoverUpsetScrubEnable};
      bins hold = {CoverUpsetHold};
      bins table_request = {CoverUpsetTableRequest};
      bins write_back = {CoverUpsetWriteBack};
      bins timer = {CoverUpsetTimer};
      bins schedule = {CoverUpsetSchedule};
      bins fifo_pointers = {CoverUpsetFifoPointers};
      bins reset_chains = {CoverUpsetResetChains};
    }
  endgroup

  function new(bht_model model_handle, bit estimator, bit vertex);
    model = model_handle;
    estimator_en = estimator;
    vertex_en = vertex;
    scan = new(estimator_en, vertex_en);
    cg_link = new();
    cg_status = new();
    cg_event = new();
    cg_truncation = new();
    cg_peaks = new();
    cg_plateau = new();
    cg_duplicate = new();
    cg_fate = new();
    cg_reject = new();
    cg_vertex = new();
    cg_control = new();
    cg_commit = new();
    cg_table = new();
    cg_saturation = new();
    cg_reset = new();
    cg_first_cycle = new();
    cg_first_header = new();
    cg_table_read = new();
    cg_table_collision = new();
    cg_table_flip = new();
    cg_upset = new();
    model.keep_table_log = 1'b1;
  endfunction

  // upset of one protected group, named as in the state table of the specification; case,
  // hyphens and underscores do not matter
  function void sample_upset(string group);
    string name = group.tolower();
    for (int i = 0; i < name.len(); i++) if (name[i] inside {"-", "_"}) name[i] = " ";
    case (name)
      "staging": upset_group = CoverUpsetStaging;
      "active": upset_group = CoverUpsetActive;
      "commit pending": upset_group = CoverUpsetCommitPending;
      "scrub enable": upset_group = CoverUpsetScrubEnable;
      "hold": upset_group = CoverUpsetHold;
      "table request": upset_group = CoverUpsetTableRequest;
      "write back": upset_group = CoverUpsetWriteBack;
      "timer": upset_group = CoverUpsetTimer;
      "schedule": upset_group = CoverUpsetSchedule;
      "fifo pointers": upset_group = CoverUpsetFifoPointers;
      "reset chains": upset_group = CoverUpsetResetChains;
      default: begin
        $error("coverage: no protected group named \"%s\"", group);
        return;
      end
    endcase
    cg_upset.sample();
  endfunction

  function void table_flip(bit [71:0] mask);
    flip_bits  = $countones(mask);
    flip_check = mask[71:64] != 0;
    cg_table_flip.sample();
  endfunction

  // reads by reader and outcome, and the requests that met
  function void table_notes();
    while (model.table_log.size() > 0) begin
      bht_model_note_t n = model.table_log.pop_front();
      if (n.kind == BhtModelNoteRead) begin
        if (n.outcome == BhtModelEccUnknown) continue;
        table_reader  = n.reader;
        table_outcome = n.outcome;
        cg_table_read.sample();
      end else if (!(n.kind inside {BhtModelNoteDrop, BhtModelNoteQueued, BhtModelNoteCorrection,
                                    BhtModelNoteSweep})) begin
        table_collision = n.kind;
        cg_table_collision.sample();
      end
    end
  endfunction

  function int period_phase(longint cycle);
    if (!model.locked) return -1;
    return int'((cycle - model.next_t0 + 36 * PeriodCycles) % PeriodCycles);
  endfunction

  function bit pipeline_busy();
    return model.locked && (model.open_events.size() > 0 || model.sent_events.size() > 0);
  endfunction

  // generator faults
  function void faults(bht_fault list[$]);
    foreach (list[i]) begin
      fault_kind  = list[i].kind;
      fault_shift = list[i].kind == FaultShift ? list[i].amount : 0;
      cg_link.sample();
    end
  endfunction

  // apb transfers, before the model takes them
  function void apb(bht_apb_item item, longint cycle, longint release_cycle);
    bht_model_reg_e kind;
    int index;
    if (cycle == release_cycle + 2) begin
      first_access = item.write;
      cg_first_cycle.sample();
    end
    kind = model.decode({item.addr[15:2], 2'b00}, index);
    if (!item.write && kind == BhtModelRegCounter && item.rdata == 32'hFFFF) begin
      saturated = index;
      cg_saturation.sample();
    end
    if (!item.write || item.slverr || item.strb != 4'hF) return;
    if (kind == BhtModelRegLutHigh) begin
      lut_traffic = pipeline_busy();
      cg_table.sample();
    end
    if (kind != BhtModelRegCtrl) return;
    traffic = pipeline_busy();
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      if (!item.wdata[bit_index]) continue;
      ctrl_action = bit_index;
      cg_control.sample();
    end
    if (item.wdata[0] && model.locked) begin
      phase = period_phase(cycle);
      consecutive = cycle - phase == last_commit_period + PeriodCycles;
      last_commit_period = cycle - phase;
      cg_commit.sample();
    end
  endfunction

  // reset edges, before the model takes them
  function void reset_assert(longint cycle);
    reset_start = cycle;
    reset_input = rx_active;
    reset_output = tx_active;
    reset_pipeline = pipeline_busy();
    reset_phase = period_phase(cycle);
  endfunction

  function void reset_release(longint cycle);
    reset_length = int'(cycle - reset_start);
    cg_reset.sample();
  endfunction

  // every cycle, after the model
  function void end_cycle(longint cycle, longint release_cycle, bit [NumLinks-1:0] rx_valid,
                          bit [NumLinks-1:0] rx_ctrl, word_t rx_data[NumLinks],
                          bit [NumOutLinks-1:0] tx_valid);
    rx_active = rx_before || rx_valid != 0;
    rx_before = rx_valid != 0;
    tx_active = tx_valid != 0;
    table_notes();
    if (cycle == release_cycle + 2) begin
      for (int l = 0; l < NumLinks; l++) begin
        if (rx_valid[l] && rx_ctrl[l] && rx_data[l][63:60] == 4'hA) first_header = 1'b1;
      end
      if (first_header) cg_first_header.sample();
      first_header = 1'b0;
    end
    foreach (model.sent_events[i]) begin
      if (model.sent_events[i].t0 > last_t0) begin
        last_t0 = model.sent_events[i].t0;
        computed(model.sent_events[i]);
      end
    end
  endfunction

  function void computed(bht_model_event ev);
    bit [63:0] header = ev.out_data[0][0];
    for (int l = 0; l < NumLinks; l++) begin
      link_status = ev.status[l];
      cg_status.sample();
    end
    resync = ev.resync;
    track_count = ev.track_count;
    cg_event.sample();
    for (int s = 0; s < NumSectors; s++) begin
      if (ev.truncated[s] == 0) continue;
      sector = s;
      truncated_copies = ev.truncated[s];
      cg_truncation.sample();
    end
    foreach (ev.fate[i]) begin
      fate = ev.fate[i];
      cg_fate.sample();
    end
    duplicates(ev);
    if (vertex_en && header[43]) vertex(ev, int'(header[42:35]));
    rescan(ev, model.lut_event);
  endfunction

  // pairs of fitted tracks that the duplicate rule joins, and the corners of four sectors
  function void duplicates(bht_model_event ev);
    bit [7:0] sectors;
    bht_model_track_t a, b;
    foreach (ev.fitted[i]) begin
      sectors = '0;
      sectors[ev.fitted[i].sector] = 1'b1;
      foreach (ev.fitted[j]) begin
        a = ev.fitted[i];
        b = ev.fitted[j];
        if (j == i || !bht_model_engine::duplicates(a, b)) continue;
        sectors[b.sector] = 1'b1;
        if (j < i) continue;
        if (a.sector == b.sector) dup_kind = CoverDupSameSector;
        else if (a.sector / 2 == b.sector / 2) dup_kind = CoverDupPhi;
        else if (a.sector % 2 == b.sector % 2) dup_kind = CoverDupEta;
        else dup_kind = CoverDupDiagonal;
        cg_duplicate.sample();
      end
      for (int eta = 0; eta < 3; eta++) begin
        if (sectors[2*eta+:4] == 4'hF) begin
          dup_kind = CoverDupCorner;
          cg_duplicate.sample();
        end
      end
    end
  endfunction

  // distance of every kept track from the edge of the vertex window
  function void vertex(bht_model_event ev, int bin);
    vertex_bin = bin;
    foreach (ev.fitted[i]) begin
      int distance;
      if (ev.fate[i] != BhtModelKept) continue;
      distance = bht_model_engine::abs_value(bht_model_engine::vertex_bin_of(ev.fitted[i].z0) -
                                             bin);
      vertex_distance = distance - ev.cfg.vertex_window;
      cg_vertex.sample();
    end
  endfunction

  // the event's sectors voted again, for what the model does not keep: peaks, plateaus and the
  // reason of every rejected fit
  function void rescan(bht_model_event ev, bht_model_lut lut);
    bht_model_cfg cfg = ev.cfg;
    bht_model_copy_t copies[8][$];
    bht_model_copy_t copy;
    bit [63:0] word;
    bit [63:0] entry;
    int phi, z, radius_value, layer, col_lo, col_hi, link;
    bit in_phi[2];
    bit in_eta;
    longint scaled_z;

    // intake in the model's order
    for (int k = 1; k <= StubsPerFrame; k++) begin
      for (int member = 0; member < 2; member++) begin
        for (int pair = 0; pair < NumPairs; pair++) begin
          link = 2 * pair + member;
          if (!ev.slot_used(link, k)) continue;
          word = ev.slot[link][k-1];
          if (!word[63]) continue;
          if (!bht_model_engine::table_entry(ev, lut, link, k, entry)) continue;
          if (!bht_model_engine::geometry(
                  entry,
                  word,
                  cfg.bend_tol,
                  phi,
                  z,
                  radius_value,
                  layer,
                  col_lo,
                  col_hi
              ))
            continue;
          in_phi[0] = phi < cfg.phi_boundary + cfg.phi_margin;
          in_phi[1] = phi >= cfg.phi_boundary - cfg.phi_margin;
          scaled_z  = 512 * longint'(z);
          for (int eta = 0; eta < 4; eta++) begin
            in_eta = (eta == 0 ||
                      scaled_z >= longint'(cfg.eta_boundary[eta] - cfg.eta_margin) * radius_value) &&
                     (eta == 3 ||
                      scaled_z < longint'(cfg.eta_boundary[eta+1] + cfg.eta_margin) * radius_value);
            if (!in_eta) continue;
            for (int phi_sector = 0; phi_sector < 2; phi_sector++) begin
              if (!in_phi[phi_sector] || copies[2*eta+phi_sector].size() >= SpecSectorCap) continue;
              copy.phi = phi - cfg.phi_origin[phi_sector];
              copy.radius = radius_value;
              copy.z = z;
              copy.layer = layer;
              copy.col_lo = col_lo;
              copy.col_hi = col_hi;
              copy.link = link;
              copy.slot = k - 1;
              copies[2*eta+phi_sector].push_back(copy);
            end
          end
        end
      end
    end

    for (int s = 0; s < NumSectors; s++) begin
      if (copies[s].size() == 0) continue;
      foreach (copies[s][i]) scan.vote(copies[s][i], cfg.k_field);
      scan.find_peaks(cfg.peak_threshold);
      peak_count = scan.overflow ? 17 : scan.peaks.size();
      cg_peaks.sample();
      plateaus();
      scan.associate(copies[s], ev);
      foreach (scan.peaks[cand]) fit_outcome(cfg, s, cand);
      scan.clear_bins();
    end
  endfunction

  // bins of equal layer count joined to each peak, and the peaks among them
  function void plateaus();
    bit seen[int];
    foreach (scan.peaks[p]) begin
      int level;
      int todo[$];
      int size;
      int peaks_in;
      if (seen.exists(scan.peaks[p])) continue;
      level = scan.layer_count(scan.peaks[p] / NumCols, scan.peaks[p] % NumCols);
      todo.push_back(scan.peaks[p]);
      seen[scan.peaks[p]] = 1'b1;
      size = 0;
      peaks_in = 0;
      while (todo.size() > 0) begin
        int index = todo.pop_front();
        int row = index / NumCols;
        int col = index % NumCols;
        size++;
        foreach (scan.peaks[q]) if (scan.peaks[q] == index) peaks_in++;
        for (int dr = -1; dr <= 1; dr++) begin
          for (int dc = -1; dc <= 1; dc++) begin
            int next = int'(NumCols) * (row + dr) + col + dc;
            if (row + dr < 0 || row + dr >= int'(NumRows)) continue;
            if (col + dc < 0 || col + dc >= int'(NumCols)) continue;
            if (seen.exists(next) || scan.layer_count(row + dr, col + dc) != level) continue;
            seen[next] = 1'b1;
            todo.push_back(next);
          end
        end
      end
      if (size < 2) continue;
      plateau_size  = size;
      plateau_peaks = peaks_in;
      cg_plateau.sample();
    end
  endfunction

  // a rejected fit is put down to the first cut that lets it through when opened
  function void fit_outcome(bht_model_cfg cfg, int s, int cand);
    bht_model_track_t track;
    int residual_cut = cfg.residual_cut;
    int chi2_cut = cfg.chi2_cut;
    track.sector = s;
    track.cand = cand;
    if (!estimator_en) begin
      if (scan.line_track(cfg, s, cand, track)) return;
      reject = CoverRejectLayers;
      cg_reject.sample();
      return;
    end
    if (scan.fit_track(cfg, s, cand, track)) return;
    cfg.chi2_cut = 4095;
    if (scan.fit_track(cfg, s, cand, track)) reject = CoverRejectChi2;
    else begin
      cfg.residual_cut = 4095;
      reject = scan.fit_track(cfg, s, cand, track) ? CoverRejectResidual : CoverRejectLayers;
    end
    cfg.residual_cut = residual_cut;
    cfg.chi2_cut = chi2_cut;
    cg_reject.sample();
  endfunction
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on UNUSEDSIGNAL
