// link CRC, one bit at a time
class crc_model;
  static function logic [31:0] update(logic [31:0] state, logic [63:0] word);
    logic feedback;
    for (int bit_index = 63; bit_index >= 0; bit_index--) begin
      feedback = state[31] ^ word[bit_index];
      state = state << 1;
      if (feedback) state ^= 32'h04C1_1DB7;
    end
    return state;
  endfunction

  // check value over the nine bytes "123456789"
  static function logic [31:0] check_value();
    logic [31:0] state;
    logic feedback;
    byte text[9] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    state = 32'hFFFF_FFFF;
    foreach (text[i]) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        feedback = state[31] ^ text[i][bit_index];
        state = state << 1;
        if (feedback) state ^= 32'h04C1_1DB7;
      end
    end
    return state;
  endfunction
endclass

// table code of the specification, built from its column rule
class hsiao_model;
  static logic [7:0] columns[64];
  static bit built = 0;

  static function void build();
    logic [7:0] weight5[8] = '{8'h1F, 8'h2F, 8'h37, 8'h3B, 8'h3D, 8'h3E, 8'h4F, 8'h57};
    int n;
    n = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(8'(value)) == 3) begin
        columns[n] = 8'(value);
        n++;
      end
    end
    foreach (weight5[i]) columns[56+i] = weight5[i];
    built = 1;
  endfunction

  static function logic [7:0] check(logic [63:0] data);
    logic [7:0] bits;
    if (!built) build();
    bits = '0;
    for (int i = 0; i < 64; i++) if (data[i]) bits ^= columns[i];
    return bits;
  endfunction

  static function logic [71:0] encode(logic [63:0] data);
    return {check(data), data};
  endfunction

  // 0 no error, 1 corrected, 2 uncorrectable
  static function int decode(logic [71:0] code, output logic [63:0] data);
    logic [7:0] syndrome;
    syndrome = code[71:64] ^ check(code[63:0]);
    data = code[63:0];
    if (syndrome == '0) return 0;
    for (int i = 0; i < 64; i++) begin
      if (syndrome == columns[i]) begin
        data[i] = ~data[i];
        return 1;
      end
    end
    return ($countones(syndrome) == 1) ? 1 : 2;
  endfunction
endclass

// one fitted track as the merger sees it
class track_item;
  bit valid;
  int qpt;
  int phi0;
  int tanl;
  int z0;
  int mask;
  int quality;
  int count;
  int sector;
  int cand;
  int stub_id[7];
  bit has_duplicate;
  bit dominant;
  bit kept;
  bit owner_drop;
  bit dup_drop;
  bit primary;
  int rank;

  function void draw(int phi_boundary, int phi_margin, int t1, int t2, int t3, int eta_margin,
                     int fill_percent, int quality_levels, int id_pool);
    valid = $urandom_range(99) < fill_percent;
    qpt   = $urandom_range(511) - 256;
    case ($urandom_range(
        4
    ))
      0: phi0 = $urandom_range(65535) - 32768;
      1: phi0 = phi_boundary + $urandom_range(400) - 200;
      2:
      phi0 = phi_boundary + (($urandom_range(1) == 1) ? phi_margin : -phi_margin) +
          $urandom_range(4) - 2;
      default: phi0 = $urandom_range(16383);
    endcase
    case ($urandom_range(
        4
    ))
      0: tanl = $urandom_range(4095) - 2048;
      1: tanl = t1 + $urandom_range(8) - 4;
      2: tanl = t2 + $urandom_range(8) - 4;
      3:
      tanl = (($urandom_range(1) == 1) ? t1 : t3) +
          (($urandom_range(1) == 1) ? eta_margin : -eta_margin) + $urandom_range(4) - 2;
      default: tanl = t3 + $urandom_range(8) - 4;
    endcase
    if (tanl > 2047) tanl = 2047;
    if (tanl < -2048) tanl = -2048;
    z0 = $urandom_range(2047) - 1024;
    mask = $urandom_range(127);
    quality = $urandom_range(quality_levels - 1);
    count = $urandom_range(7);
    foreach (stub_id[l]) stub_id[l] = mask[l] ? $urandom_range(id_pool - 1) : 0;
  endfunction

  function logic [63:0] word();
    logic [63:0] w;
    w = '0;
    w[63] = 1'b1;
    w[62:54] = 9'(qpt);
    w[53:40] = 14'(phi0);
    w[39:28] = 12'(tanl);
    w[27:17] = 11'(z0);
    w[16:10] = 7'(mask);
    w[9:7] = 3'(quality);
    w[6] = primary;
    w[5:3] = 3'(sector);
    w[2:0] = 3'(count);
    return w;
  endfunction

  function int vertex_bin();
    return (z0 + 1024) >> 3;
  endfunction
endclass

// one event through merger, vertex result and egress
class event_item;
  int number;
  int intake_start;
  int phi_boundary;
  int phi_margin;
  int eta[3];
  int eta_margin;
  int id_pool;
  track_item tracks[8][16];
  bit truncated[8];
  bit overflow[8];
  int event_id;
  bit resync;
  int link_status[18];
  int kept_count;
  int owner_drops;
  int dup_drops;
  int owner_by_step[32];
  int dup_by_step[32];
  bit vertex_tagged;
  int vertex_bin;
  int vertex_window;
  logic [63:0] frame[4][34];

  function new(int event_number, int start);
    number = event_number;
    intake_start = start;
    for (int s = 0; s < 8; s++) begin
      for (int k = 0; k < 16; k++) begin
        tracks[s][k] = new();
        tracks[s][k].sector = s;
        tracks[s][k].cand = k;
      end
    end
  endfunction

  function void draw_frame();
    phi_boundary = 8192 + $urandom_range(2000) - 1000;
    phi_margin = ($urandom_range(4) == 0) ? 0 : $urandom_range(1000);
    eta[1] = $urandom_range(400) - 200;
    eta[0] = eta[1] - 1 - $urandom_range(600);
    eta[2] = eta[1] + 1 + $urandom_range(600);
    eta_margin = ($urandom_range(4) == 0) ? 0 : $urandom_range(300);
    for (int s = 0; s < 8; s++) begin
      truncated[s] = $urandom_range(3) == 0;
      overflow[s]  = $urandom_range(3) == 0;
    end
    event_id = $urandom_range(65535);
    resync   = 1'($urandom_range(1));
    foreach (link_status[l]) link_status[l] = ($urandom_range(3) == 0) ? $urandom_range(6) : 0;
    vertex_window = ($urandom_range(3) == 0) ? $urandom_range(255) : $urandom_range(12);
  endfunction

  function void draw();
    int fill_percent;
    int quality_levels;
    int pools[4] = '{2, 4, 16, 512};
    draw_frame();
    case ($urandom_range(
        3
    ))
      0: fill_percent = 0;
      1: fill_percent = 100;
      default: fill_percent = $urandom_range(100);
    endcase
    quality_levels = ($urandom_range(1) == 1) ? 2 : 8;
    id_pool = pools[$urandom_range(3)];
    for (int s = 0; s < 8; s++) begin
      for (int k = 0; k < 16; k++) begin
        tracks[s][k].draw(phi_boundary, phi_margin, eta[0], eta[1], eta[2], eta_margin,
                          fill_percent, quality_levels, id_pool);
      end
    end
  endfunction

  function bit owned(track_item t);
    int p;
    int e;
    bit phi_ok;
    bit eta_ok;
    p = t.sector % 2;
    e = t.sector / 2;
    phi_ok = (p == 0) ? (t.phi0 < phi_boundary) : (t.phi0 >= phi_boundary);
    case (e)
      0: eta_ok = t.tanl < eta[0];
      1: eta_ok = (t.tanl >= eta[0]) && (t.tanl < eta[1]);
      2: eta_ok = (t.tanl >= eta[1]) && (t.tanl < eta[2]);
      default: eta_ok = t.tanl >= eta[2];
    endcase
    return phi_ok && eta_ok;
  endfunction

  // the same test with every boundary moved out by the margin, outer edges unchecked
  function bit in_guard(track_item t);
    int p;
    int e;
    bit phi_ok;
    bit eta_ok;
    p = t.sector % 2;
    e = t.sector / 2;
    phi_ok = (p == 0) ? (t.phi0 < phi_boundary + phi_margin) :
        (t.phi0 >= phi_boundary - phi_margin);
    eta_ok = (e == 0 || t.tanl >= eta[e-1] - eta_margin) &&
        (e == 3 || t.tanl < eta[e] + eta_margin);
    return phi_ok && eta_ok;
  endfunction

  // at least 2 shared stubs and at least half the layers of the shorter track
  static function bit duplicates(track_item a, track_item b);
    int shared;
    int eta_distance;
    int layers_a;
    int layers_b;
    if (!a.valid || !b.valid || (a.sector == b.sector && a.cand == b.cand)) return 0;
    eta_distance = a.sector / 2 - b.sector / 2;
    if (eta_distance > 1 || eta_distance < -1) return 0;
    shared   = 0;
    layers_a = 0;
    layers_b = 0;
    for (int l = 0; l < 7; l++) begin
      if (a.mask[l] && b.mask[l] && a.stub_id[l] == b.stub_id[l]) shared++;
      layers_a += a.mask[l];
      layers_b += b.mask[l];
    end
    return shared >= 2 && 2 * shared >= (layers_a < layers_b ? layers_a : layers_b);
  endfunction

  // the higher quality first, then owned, then the lower address
  function bit beats(track_item x, track_item y);
    if (x.quality != y.quality) return x.quality > y.quality;
    if (owned(x) != owned(y)) return owned(x);
    return 16 * x.sector + x.cand < 16 * y.sector + y.cand;
  endfunction

  // duplicate rule, ranking, vertex and the four frames
  function void predict();
    track_item ordered[$];
    logic [63:0] header;
    logic [31:0] crc;
    int on_link;
    int histogram[256];
    int best;
    int window;
    int weight;
    foreach (owner_by_step[i]) begin
      owner_by_step[i] = 0;
      dup_by_step[i]   = 0;
    end
    kept_count  = 0;
    owner_drops = 0;
    dup_drops   = 0;

    // a track is dominant when none of its duplicates beats it
    for (int s = 0; s < 8; s++) begin
      for (int k = 0; k < 16; k++) begin
        track_item t = tracks[s][k];
        t.has_duplicate = 0;
        t.dominant = 1;
        for (int s2 = 0; s2 < 8; s2++) begin
          for (int k2 = 0; k2 < 16; k2++) begin
            if (duplicates(t, tracks[s2][k2])) begin
              t.has_duplicate = 1;
              if (beats(tracks[s2][k2], t)) t.dominant = 0;
            end
          end
        end
      end
    end

    // only a dominant duplicate that beats a track drops it
    for (int s = 0; s < 8; s++) begin
      for (int k = 0; k < 16; k++) begin
        track_item t = tracks[s][k];
        bit dominated;
        dominated = 0;
        for (int s2 = 0; s2 < 8; s2++) begin
          for (int k2 = 0; k2 < 16; k2++) begin
            track_item other = tracks[s2][k2];
            if (duplicates(t, other) && other.dominant && beats(other, t)) dominated = 1;
          end
        end
        t.owner_drop = t.valid && !t.has_duplicate && !in_guard(t);
        t.dup_drop = t.valid && t.has_duplicate && dominated;
        t.kept = t.valid && !t.owner_drop && !t.dup_drop;
        t.primary = 0;
        owner_by_step[(16*s+k)/4] += int'(t.owner_drop);
        dup_by_step[(16*s+k)/4] += int'(t.dup_drop);
        owner_drops += int'(t.owner_drop);
        dup_drops += int'(t.dup_drop);
        if (t.kept) begin
          ordered.push_back(t);
          kept_count++;
        end
      end
    end
    foreach (ordered[i]) begin
      ordered[i].rank = 0;
      foreach (ordered[j]) begin
        if (ordered[j].quality > ordered[i].quality ||
            (ordered[j].quality == ordered[i].quality &&
             16 * ordered[j].sector + ordered[j].cand < 16 * ordered[i].sector + ordered[i].cand)) begin
          ordered[i].rank++;
        end
      end
    end

    // vertex with the reset weights, lowest bin on a tie
    foreach (histogram[b]) histogram[b] = 0;
    foreach (ordered[i]) begin
      int magnitude = ordered[i].qpt < 0 ? -ordered[i].qpt : ordered[i].qpt;
      weight = 32 - ((magnitude >> 3) > 31 ? 31 : (magnitude >> 3));
      histogram[ordered[i].vertex_bin()] += weight;
      if (histogram[ordered[i].vertex_bin()] > 65535) histogram[ordered[i].vertex_bin()] = 65535;
    end
    vertex_tagged = kept_count > 0;
    vertex_bin = 0;
    best = -1;
    if (vertex_tagged) begin
      for (int b = 0; b < 256; b++) begin
        window = histogram[b] + (b > 0 ? histogram[b-1] : 0) + (b < 255 ? histogram[b+1] : 0);
        if (window > best) begin
          best = window;
          vertex_bin = b;
        end
      end
    end
    foreach (ordered[i]) begin
      int distance = ordered[i].vertex_bin() - vertex_bin;
      ordered[i].primary = vertex_tagged && (distance < 0 ? -distance : distance) <= vertex_window;
    end

    header = '0;
    header[63:60] = 4'hA;
    header[59:44] = 16'(event_id);
    header[43] = vertex_tagged;
    header[42:35] = 8'(vertex_bin);
    for (int s = 0; s < 8; s++) begin
      header[27+s] = overflow[s];
      header[19+s] = truncated[s];
    end
    header[18] = resync;
    for (int l = 0; l < 18; l++) header[l] = !(link_status[l] == 0 || link_status[l] == 6);
    for (int link = 0; link < 4; link++) begin
      frame[link][0] = header;
      for (int slot = 0; slot < 32; slot++) frame[link][1+slot] = '0;
      on_link = 0;
      foreach (ordered[i]) begin
        if (ordered[i].rank % 4 == link) begin
          frame[link][1+ordered[i].rank/4] = ordered[i].word();
          on_link++;
        end
      end
      crc = 32'hFFFF_FFFF;
      for (int w = 0; w < 33; w++) crc = crc_model::update(crc, frame[link][w]);
      frame[link][33] = {4'hC, 12'h0, 8'(kept_count), 2'b0, 6'(on_link), crc};
    end
  endfunction
endclass

// register file reference, register view of the specification
class regfile_model;
  static
  int unsigned
  StageMask[16] = '{
      32'h0003_FFFF,
      32'h77FF_FFFF,
      32'h0FFF_3FFF,
      32'h3FFF_3FFF,
      32'h0FFF_0FFF,
      32'h0FFF_0FFF,
      32'h0FFF_0FFF,
      32'h00FF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };
  logic [31:0] staging[16];
  logic [31:0] active[16];
  bit pending;
  int link_count[18][5];
  int trunc_count[8];
  int overflow_count[8];
  int bend_count;
  int reject_count;
  int owner_count;
  int dup_count;
  int event_count;
  int resync_count;
  int lock_count;
  int last_event_id;
  logic [31:0] hold;
  bit hold_full;
  bit scrub;
  logic [31:0] table_error;
  int correction_count;
  int uncorrectable_count;
  int table_drop_count;
  int sweep_count;
  int upset_count;

  function void reset();
    staging[0] = 32'h0003_FFFF;
    staging[1] = 7000 | (32 << 16) | (5 << 24) | (4 << 28);
    staging[2] = 8192 | (512 << 16);
    staging[3] = 4096 | (12288 << 16);
    staging[4] = 32'h0000_0E00;
    staging[5] = 512 | (64 << 16);
    staging[6] = 1024 | (4095 << 16);
    staging[7] = 2397 | (4 << 16);
    for (int j = 0; j < 8; j++) begin
      staging[8+j] = '0;
      for (int n = 0; n < 4; n++) staging[8+j][8*n+:8] = 8'(32 - (4 * j + n));
    end
    active  = staging;
    pending = 0;
    foreach (link_count[l, k]) link_count[l][k] = 0;
    clear_counters();
    lock_count = 0;
    last_event_id = 0;
    hold = '0;
    hold_full = 0;
    scrub = 0;
  endfunction

  function void clear_counters();
    foreach (link_count[l, k]) link_count[l][k] = 0;
    foreach (trunc_count[s]) begin
      trunc_count[s] = 0;
      overflow_count[s] = 0;
    end
    bend_count   = 0;
    reject_count = 0;
    owner_count  = 0;
    dup_count    = 0;
    event_count  = 0;
    resync_count = 0;
    lock_count   = 0;
    correction_count = 0;
    uncorrectable_count = 0;
    table_drop_count = 0;
    sweep_count = 0;
    upset_count = 0;
    table_error = '0;
  endfunction

  static function int saturate(int value);
    return (value > 65535) ? 65535 : value;
  endfunction

  // kind of address: 0 unmapped, 1 read-only, 2 writable register, 3 table low, 4 table high
  static function int kind(int addr);
    int a;
    a = addr & 'hFFFC;
    if (a == 'h0 || a == 'h4 || a == 'hC || a == 'h14) return 1;
    if (a == 'h8 || a == 'h10) return 2;
    if (a >= 'h100 && a < 'h140) return 2;
    if (a >= 'h200 && a < 'h240) return 1;
    if (a >= 'h400 && a < 'h400 + 32 * 18 && ((a - 'h400) % 32) < 20) return 1;
    if (a >= 'h800 && a < 'h870) return 1;
    if (a >= 'h4000 && a < 'h4000 + 9 * 'h800) return ((a % 8) == 0) ? 3 : 4;
    return 0;
  endfunction

  function logic [31:0] read(int addr, bit locked);
    int a;
    a = addr & 'hFFFC;
    case (a)
      'h0: return 32'h4248_5401;
      // L of the specification without the estimator
      'h4: return {16'd298, 8'd8, 8'd0};
      'h8: return '0;
      'hC: return {16'(last_event_id), 14'b0, pending, locked};
      'h10: return 32'(scrub);
      'h14: return table_error;
      'h85C: return 32'(correction_count);
      'h860: return 32'(uncorrectable_count);
      'h864: return 32'(table_drop_count);
      'h868: return 32'(sweep_count);
      'h86C: return 32'(upset_count);
      'h840: return 32'(bend_count);
      'h844: return 32'(reject_count);
      'h848: return 32'(owner_count);
      'h858: return 32'(dup_count);
      'h84C: return 32'(event_count);
      'h850: return 32'(resync_count);
      'h854: return 32'(lock_count);
      default: ;
    endcase
    if (a >= 'h100 && a < 'h140) return staging[(a-'h100)/4];
    if (a >= 'h200 && a < 'h240) return active[(a-'h200)/4];
    if (a >= 'h400 && a < 'h800) return 32'(link_count[(a-'h400)/32][((a-'h400)%32)/4]);
    if (a >= 'h800 && a < 'h820) return 32'(trunc_count[(a-'h800)/4]);
    if (a >= 'h820 && a < 'h840) return 32'(overflow_count[(a-'h820)/4]);
    return 'x;
  endfunction

  // configuration as the units see it, packed from the staging layout
  static function bht_pkg::cfg_t to_cfg(logic [31:0] words[16]);
    bht_pkg::cfg_t cfg;
    cfg.link_enable = words[0][17:0];
    cfg.k_field = words[1][15:0];
    cfg.bend_tol = words[1][23:16];
    cfg.peak_threshold = words[1][26:24];
    cfg.min_layers = words[1][30:28];
    cfg.phi_boundary = words[2][13:0];
    cfg.phi_margin = words[2][27:16];
    cfg.phi_origin[0] = words[3][13:0];
    cfg.phi_origin[1] = words[3][29:16];
    cfg.eta_boundary[0] = words[4][11:0];
    cfg.eta_boundary[1] = words[4][27:16];
    cfg.eta_boundary[2] = words[5][11:0];
    cfg.eta_margin = words[5][27:16];
    cfg.residual_cut = words[6][11:0];
    cfg.chi2_cut = words[6][27:16];
    cfg.qpt_gain = words[7][15:0];
    cfg.vertex_window = words[7][23:16];
    for (int i = 0; i < 32; i++) cfg.vertex_weight[i] = words[8+i/4][8*(i%4)+:8];
    return cfg;
  endfunction
endclass

module tb_backend;
  import bht_pkg::*;

  localparam int unsigned NumEvents = 20;
  localparam int unsigned FlushEvent = 17;
  localparam int unsigned RestartEvents = 8;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int FlushOffsets[9] = '{0, 17, 31, 34, 35, 36, 51, 74, 90};

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int cycle;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // merger and egress
  logic flush;
  sched_t sched_merge;
  cfg_t sched_merge_cfg;
  sched_t sched_rank;
  sched_t sched_egress;
  event_desc_t sched_egress_desc;
  track_lane_t [NumPipes-1:0] line_merge_track;
  sector_flags_t [NumSectors-1:0][1:0] sector_merge_flags;
  logic egress_merge_rd_parity;
  logic [4:0] egress_merge_rd_slot;
  track_lane_t [NumOutLinks-1:0] merge_egress_track;
  merge_summary_t [1:0] merge_egress_summary;
  logic [2:0] merge_reg_owner_drop;
  logic [2:0] merge_reg_dup_drop;
  vertex_track_t [NumOutLinks-1:0] merge_vertex_track;
  vertex_result_t [1:0] vertex_result;
  logic [NumOutLinks-1:0] tx_valid;
  logic [NumOutLinks-1:0] tx_ctrl;
  logic [NumOutLinks-1:0][WordWidth-1:0] tx_data;

  // The merger and egress clock is stopped for the counter run at the end, which leaves
  // them idle, because their evaluation would take most of that run's simulation time.
  bit pipe_stopped = 1'b0;
  logic pipe_clk;
  assign pipe_clk = clk & !pipe_stopped;

  bht_merger u_merger (
      .clk_i                   (pipe_clk),
      .rst_ni                  (rst_n),
      .flush_i                 (flush),
      .sched_merge_i           (sched_merge),
      .sched_merge_cfg_i       (sched_merge_cfg),
      .sched_rank_i            (sched_rank),
      .line_merge_track_i      (line_merge_track),
      .sector_merge_flags_i    (sector_merge_flags),
      .egress_merge_rd_parity_i(egress_merge_rd_parity),
      .egress_merge_rd_slot_i  (egress_merge_rd_slot),
      .merge_egress_track_o    (merge_egress_track),
      .merge_egress_summary_o  (merge_egress_summary),
      .merge_vertex_track_o    (merge_vertex_track),
      .merge_reg_owner_drop_o  (merge_reg_owner_drop),
      .merge_reg_dup_drop_o    (merge_reg_dup_drop)
  );

  // the vertex results come from the testbench model, so the egress is built with them
  bht_egress #(
      .VertexEnable(1'b1)
  ) u_egress (
      .clk_i                     (pipe_clk),
      .rst_ni                    (rst_n),
      .flush_i                   (flush),
      .sched_egress_i            (sched_egress),
      .sched_egress_desc_i       (sched_egress_desc),
      .sched_egress_table_error_i(1'b0),
      .egress_merge_rd_parity_o  (egress_merge_rd_parity),
      .egress_merge_rd_slot_o    (egress_merge_rd_slot),
      .merge_egress_track_i      (merge_egress_track),
      .merge_egress_summary_i    (merge_egress_summary),
      .vertex_egress_result_i    (vertex_result),
      .tx_valid_o                (tx_valid),
      .tx_ctrl_o                 (tx_ctrl),
      .tx_data_o                 (tx_data)
  );

  // register file
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic period_start;
  logic locked;
  logic desc_valid;
  event_desc_t desc;
  align_count_t align_count;
  logic [NumPairs-1:0] bend_drop;
  logic [NumSectors-1:0][3:0] trunc_inc;
  logic [NumSectors-1:0] overflow_inc;
  logic [NumPipes-1:0] reject;
  logic [2:0] owner_drop;
  logic [2:0] dup_drop;
  cfg_t reg_cfg;
  logic relock;
  lut_req_t lut_req;
  logic [NumPairs-1:0] lut_ack;
  logic [NumPairs-1:0][WordWidth-1:0] lut_rdata;
  logic [NumPairs-1:0] lut_error;
  geom_ecc_t [NumPairs-1:0] geom_ecc;
  logic scrub;
  logic reset_upset;
  logic align_upset;
  logic sched_upset;
  logic [NumPairs-1:0] geom_upset;
  logic dist_upset;

  bht_regfile u_regfile (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .psel_i                  (psel),
      .penable_i               (penable),
      .pwrite_i                (pwrite),
      .paddr_i                 (paddr),
      .pwdata_i                (pwdata),
      .pstrb_i                 (pstrb),
      .pprot_i                 (3'b000),
      .pready_o                (pready),
      .prdata_o                (prdata),
      .pslverr_o               (pslverr),
      .align_reg_period_start_i(period_start),
      .align_reg_locked_i      (locked),
      .align_reg_desc_valid_i  (desc_valid),
      .align_reg_desc_i        (desc),
      .align_reg_count_i       (align_count),
      .geom_reg_bend_drop_i    (bend_drop),
      .dist_reg_trunc_i        (trunc_inc),
      .sector_reg_overflow_i   (overflow_inc),
      .line_reg_reject_i       (reject),
      .merge_reg_owner_drop_i  (owner_drop),
      .merge_reg_dup_drop_i    (dup_drop),
      .reg_cfg_o               (reg_cfg),
      .reg_align_relock_o      (relock),
      .reg_geom_lut_o          (lut_req),
      .geom_reg_lut_ack_i      (lut_ack),
      .geom_reg_lut_rdata_i    (lut_rdata),
      .geom_reg_lut_error_i    (lut_error),
      .geom_reg_ecc_i          (geom_ecc),
      .reg_geom_scrub_o        (scrub),
      .reset_reg_upset_i       (reset_upset),
      .align_reg_upset_i       (align_upset),
      .sched_reg_upset_i       (sched_upset),
      .geom_reg_upset_i        (geom_upset),
      .dist_reg_upset_i        (dist_upset)
  );

  // merger and egress stimulus and checks
  event_item events[$];
  int flush_cycle = -1;
  int reset_cycle = -1;
  int flushes_checked = 0;
  bit pipe_done;

  // an event's pulse is issued when it comes before the flush or the event starts after it
  function automatic bit issued(event_item ev, int pulse);
    return (pulse < flush_cycle || flush_cycle < 0 || ev.intake_start > flush_cycle) &&
        (pulse < reset_cycle || reset_cycle < 0 || ev.intake_start > reset_cycle);
  endfunction

  // the reset clears the outputs within its first cycle
  function automatic bit before_reset(event_item ev, int at);
    return at < reset_cycle || reset_cycle < 0 || ev.intake_start > reset_cycle;
  endfunction

  function automatic int rank_start(event_item ev);
    return ev.intake_start + Period;
  endfunction

  function automatic int egress_start(event_item ev);
    return ev.intake_start + 2 * Period + LatVertex;
  endfunction

  // the vertex unit writes the result of its parity at the end of cycle 38 after the rank start
  localparam int VertexReady = 39;

  task automatic drive_pipeline(int at);
    int step;
    event_item ev;
    sched_merge = '0;
    sched_rank = '0;
    sched_egress = '0;
    line_merge_track = '0;
    flush = (at == flush_cycle);
    foreach (events[i]) begin
      ev = events[i];
      if (at == ev.intake_start && issued(ev, at) && !flush) begin
        sched_merge = '{start: 1'b1, index: 2'(ev.number)};
        sched_merge_cfg = $bits(cfg_t)'({15{$urandom}});
        sched_merge_cfg.phi_boundary = 14'(ev.phi_boundary);
        sched_merge_cfg.phi_margin = 12'(ev.phi_margin);
        for (int e = 0; e < 3; e++) sched_merge_cfg.eta_boundary[e] = 12'(ev.eta[e]);
        sched_merge_cfg.eta_margin = 12'(ev.eta_margin);
        for (int s = 0; s < 8; s++) begin
          sector_merge_flags[s][ev.number%2] = '{
              truncated: ev.truncated[s],
              overflow: ev.overflow[s]
          };
          sector_merge_flags[s][1-ev.number%2] = sector_flags_t'($urandom_range(3));
        end
      end
      if (at == rank_start(ev) && issued(ev, at) && !flush) begin
        sched_rank = '{start: 1'b1, index: 2'(ev.number)};
      end
      if (at == rank_start(ev) + VertexReady && issued(ev, at) && !flush) begin
        vertex_result[ev.number%2] = '{
            found: ev.vertex_tagged,
            bin: 8'(ev.vertex_bin),
            window: 8'(ev.vertex_window)
        };
      end
      if (at == egress_start(ev) && issued(ev, at) && !flush) begin
        sched_egress = '{start: 1'b1, index: 2'(ev.number)};
        sched_egress_desc.event_id = 16'(ev.event_id);
        sched_egress_desc.resync = ev.resync;
        for (int l = 0; l < 18; l++)
        sched_egress_desc.link_status[l] = link_status_e'(ev.link_status[l]);
      end
      if (at >= ev.intake_start && at < ev.intake_start + 32 && issued(ev, at) && !flush) begin
        step = at - ev.intake_start;
        for (int q = 0; q < 4; q++) begin
          track_item t = ev.tracks[2*q+step%2][step/2];
          if (t.valid) begin
            line_merge_track[q].track.valid = 1'b1;
            line_merge_track[q].track.qpt = 9'(t.qpt);
            line_merge_track[q].track.phi0 = 16'(t.phi0);
            line_merge_track[q].track.tanl = 12'(t.tanl);
            line_merge_track[q].track.z0 = 11'(t.z0);
            line_merge_track[q].track.mask = 7'(t.mask);
            line_merge_track[q].track.quality = 3'(t.quality);
            line_merge_track[q].track.count = 3'(t.count);
            for (int l = 0; l < 7; l++) line_merge_track[q].stub_id[l] = stub_id_t'(t.stub_id[l]);
            line_merge_track[q].sector = 3'(t.sector);
            line_merge_track[q].cand   = 4'(t.cand);
          end else begin
            line_merge_track[q].track.qpt = 9'($urandom);
          end
        end
      end
    end
  endtask

  // expected link words, drops and vertex lanes by cycle
  logic [3:0][63:0] expected_word[int];
  bit [3:0] expected_ctrl[int];
  int expected_drop[int];
  int expected_dup[int];
  bit ignore_drops[int];
  track_item expected_vertex[int][4];
  int vertex_tracks = 0;

  function automatic void show_step(int at);
    foreach (events[i]) begin
      if (at - 1 >= rank_start(events[i]) && at - 1 < rank_start(events[i]) + 32) begin
        automatic int step = at - 1 - rank_start(events[i]);
        $display("event %0d rank step %0d boundary %0d margin %0d eta %0d %0d %0d margin %0d",
                 events[i].number, step, events[i].phi_boundary, events[i].phi_margin,
                 events[i].eta[0], events[i].eta[1], events[i].eta[2], events[i].eta_margin);
        for (int n = 0; n < 4; n++) begin
          automatic track_item t = events[i].tracks[(4*step+n)/16][(4*step+n)%16];
          $display(
              "  s%0d k%0d valid %0d phi0 %0d tanl %0d mask %b ids %p owned %0d guard %0d kept %0d",
              t.sector, t.cand, t.valid, t.phi0, t.tanl, 7'(t.mask), t.stub_id, events[i].owned(t),
              events[i].in_guard(t), t.kept);
        end
      end
    end
  endfunction

  task automatic check_pipeline(int at);
    if (expected_word.exists(at)) begin
      if (tx_valid !== 4'hF || tx_ctrl !== expected_ctrl[at] || tx_data !== expected_word[at]) begin
        for (int l = 0; l < 4; l++) begin
          $display("link %0d: got valid %b ctrl %b data %h, want ctrl %b data %h", l, tx_valid[l],
                   tx_ctrl[l], tx_data[l], expected_ctrl[at][l], expected_word[at][l]);
        end
        $fatal(1, "output word mismatch at cycle %0d", at);
      end
    end else if (tx_valid !== '0 || tx_ctrl !== '0 || tx_data !== '0) begin
      $fatal(1, "output link not idle at cycle %0d", at);
    end
    if (!ignore_drops.exists(at)) begin
      int want_owner = expected_drop.exists(at) ? expected_drop[at] : 0;
      int want_dup = expected_dup.exists(at) ? expected_dup[at] : 0;
      if (merge_reg_owner_drop !== 3'(want_owner) || merge_reg_dup_drop !== 3'(want_dup)) begin
        show_step(at);
        $fatal(1, "drops at cycle %0d: ownership %0d duplicate %0d, want %0d and %0d", at,
               merge_reg_owner_drop, merge_reg_dup_drop, want_owner, want_dup);
      end
    end
    if (expected_vertex.exists(at)) begin
      for (int lane = 0; lane < 4; lane++) begin
        track_item t = expected_vertex[at][lane];
        if (merge_vertex_track[lane].valid !== t.kept || (t.kept && (
            merge_vertex_track[lane].qpt !== 9'(t.qpt) || merge_vertex_track[lane].z0 !== 11'(t.z0)))) begin
          show_step(at);
          $fatal(1,
                 "vertex lane %0d at cycle %0d: valid %b qpt %0d z0 %0d, want s%0d k%0d kept %0d",
                 lane, at, merge_vertex_track[lane].valid, merge_vertex_track[lane].qpt,
                 merge_vertex_track[lane].z0, t.sector, t.cand, t.kept);
        end
        vertex_tracks += int'(t.kept);
      end
    end
  endtask

  int planned_events = 0;
  int planned_kept = 0;
  int planned_owner = 0;
  int planned_dup = 0;

  function automatic void expect_event(event_item ev);
    int at;
    planned_events++;
    planned_kept += ev.kept_count;
    planned_owner += ev.owner_drops;
    planned_dup += ev.dup_drops;
    for (int step = 0; step < 32; step++) begin
      at = rank_start(ev) + step + 1;
      if (issued(ev, at - 1) && before_reset(ev, at)) begin
        expected_drop[at] = ev.owner_by_step[step];
        expected_dup[at]  = ev.dup_by_step[step];
        for (int lane = 0; lane < 4; lane++) begin
          expected_vertex[at][lane] = ev.tracks[(4*step+lane)/16][(4*step+lane)%16];
        end
      end
    end
    for (int w = 0; w < 34; w++) begin
      at = egress_start(ev) + LatEgress + w;
      if (!issued(ev, egress_start(ev)) || !issued(ev, at - 1) || !before_reset(ev, at)) continue;
      for (int l = 0; l < 4; l++) expected_word[at][l] = ev.frame[l][w];
      expected_ctrl[at] = (w == 0 || w == 33) ? 4'hF : 4'h0;
    end
  endfunction

  // the ranking stages may still run for two cycles after a flush
  function automatic void mark_flush(int at);
    for (int n = 1; n <= 2; n++) ignore_drops[at+n] = 1;
  endfunction

  // directed duplicate constellations
  int next_stub = 256;
  int constellations = 0;
  int directed_tracks[3];

  localparam int Owned = 0;
  localparam int GuardOnly = 1;
  localparam int Outside = 2;
  localparam int Kept = 0;
  localparam int OwnerDrop = 1;
  localparam int DupDrop = 2;

  function automatic int fresh_stub();
    next_stub = (next_stub == 511) ? 256 : next_stub + 1;
    return next_stub;
  endfunction

  // a track of a sector with the given layers, stub ids and position against its boundaries
  function automatic track_item place(event_item ev, int sector, int ids[7], int position);
    track_item t;
    int p = sector % 2;
    int e = sector / 2;
    int k = 0;
    while (ev.tracks[sector][k].valid) k++;
    t = ev.tracks[sector][k];
    t.valid = 1;
    t.mask = 0;
    foreach (ids[l]) begin
      t.stub_id[l] = (ids[l] >= 0) ? ids[l] : 0;
      if (ids[l] >= 0) t.mask |= 1 << l;
    end
    t.qpt = $urandom_range(511) - 256;
    t.z0 = $urandom_range(2047) - 1024;
    t.quality = $urandom_range(7);
    t.count = $urandom_range(7);
    if (e == 0) t.tanl = ev.eta[0] - 1 - $urandom_range(50);
    else if (e == 3) t.tanl = ev.eta[2] + $urandom_range(50);
    else t.tanl = ev.eta[e-1] + (ev.eta[e] - ev.eta[e-1]) / 2;
    case (position)
      Owned:
      t.phi0 = (p == 0) ? ev.phi_boundary - 1 - $urandom_range(200) :
          ev.phi_boundary + $urandom_range(200);
      GuardOnly:
      t.phi0 = (p == 0) ? ev.phi_boundary + $urandom_range(ev.phi_margin - 1) :
          ev.phi_boundary - 1 - $urandom_range(ev.phi_margin - 1);
      default:
      t.phi0 = (p == 0) ? ev.phi_boundary + ev.phi_margin + $urandom_range(200) :
          ev.phi_boundary - ev.phi_margin - 1 - $urandom_range(200);
    endcase
    return t;
  endfunction

  // stub ids of a track, -1 where the layer is not in the mask
  function automatic void ids_of(output int ids[7], input int mask, input int shared[7]);
    foreach (ids[l]) ids[l] = mask[l] ? ((shared[l] >= 0) ? shared[l] : fresh_stub()) : -1;
  endfunction

  typedef struct {
    track_item track;
    int fate;
    string what;
  } planned_t;

  planned_t planned[$];

  function automatic void plan(track_item t, int fate, string what);
    planned.push_back('{track: t, fate: fate, what: what});
  endfunction

  // w beats x, x beats y and y beats z, each pair of neighbours shares two of four layers
  // and no other pair shares a stub, so y and z are both kept
  function automatic void chain_of_four(event_item ev, int sectors[4], int qualities[4]);
    int none[7] = '{-1, -1, -1, -1, -1, -1, -1};
    int shared[7];
    int ids[7];
    track_item chain[4];
    shared = none;
    shared[0] = fresh_stub();
    shared[1] = fresh_stub();
    ids_of(ids, 'b0001111, shared);
    chain[0]  = place(ev, sectors[0], ids, GuardOnly);
    shared[4] = fresh_stub();
    shared[5] = fresh_stub();
    ids_of(ids, 'b0110011, shared);
    chain[1] = place(ev, sectors[1], ids, GuardOnly);
    shared = none;
    shared[4] = chain[1].stub_id[4];
    shared[5] = chain[1].stub_id[5];
    shared[2] = fresh_stub();
    shared[3] = fresh_stub();
    ids_of(ids, 'b0111100, shared);
    chain[2] = place(ev, sectors[2], ids, GuardOnly);
    shared = none;
    shared[2] = chain[2].stub_id[2];
    shared[3] = chain[2].stub_id[3];
    ids_of(ids, 'b1001101, shared);
    chain[3] = place(ev, sectors[3], ids, GuardOnly);
    for (int n = 0; n < 4; n++) begin
      chain[n].quality = (qualities[n] >= 0) ? qualities[n] : chain[0].quality;
    end
    plan(chain[0], Kept, "chain of four, head");
    plan(chain[1], DupDrop, "chain of four, second");
    plan(chain[2], Kept, "chain of four, third, beaten only by the dropped second");
    plan(chain[3], Kept, "chain of four, tail, beaten only by the kept third");
  endfunction

  function automatic void directed_event(event_item ev, int variant);
    int none[7] = '{-1, -1, -1, -1, -1, -1, -1};
    int shared[7];
    int ids[7];
    track_item x;
    track_item y;
    track_item z;
    track_item w;
    ev.draw_frame();
    ev.phi_margin = 100 + $urandom_range(600);
    ev.eta_margin = 20 + $urandom_range(100);
    planned.delete();
    if (variant == 0) begin
      // two shared stubs, neither owned, the lower sector stays
      shared = none;
      shared[0] = fresh_stub();
      shared[1] = fresh_stub();
      ids_of(ids, 'b0001111, shared);
      x = place(ev, 2, ids, GuardOnly);
      ids_of(ids, 'b0011011, shared);
      y = place(ev, 3, ids, GuardOnly);
      y.quality = x.quality;
      plan(x, Kept, "two shared stubs, equal quality, lower sector");
      plan(y, DupDrop, "two shared stubs, equal quality, higher sector");

      // neither owned, a seven-layer copy of higher quality beats a five-layer copy
      shared = none;
      for (int l = 1; l < 6; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b0111110, shared);
      x = place(ev, 2, ids, GuardOnly);
      ids_of(ids, 'b1111111, shared);
      y = place(ev, 5, ids, Outside);
      x.quality = 3 + $urandom_range(3);
      y.quality = x.quality + 1;
      plan(x, DupDrop, "five layers, lower quality, lower sector");
      plan(y, Kept, "seven layers, higher quality, higher sector");

      // one shared stub is no duplicate, so each track is judged by its guard band
      shared = none;
      shared[3] = fresh_stub();
      ids_of(ids, 'b0111000, shared);
      x = place(ev, 4, ids, GuardOnly);
      ids_of(ids, 'b1001100, shared);
      y = place(ev, 5, ids, Outside);
      plan(x, Kept, "one shared stub, inside the guard band");
      plan(y, OwnerDrop, "one shared stub, outside the guard band");

      // three sectors of equal quality, the owned one stays
      shared = none;
      for (int l = 2; l < 5; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b0011100, shared);
      x = place(ev, 0, ids, GuardOnly);
      ids_of(ids, 'b0111100, shared);
      y = place(ev, 1, ids, Owned);
      ids_of(ids, 'b1011110, shared);
      z = place(ev, 2, ids, GuardOnly);
      x.quality = y.quality;
      z.quality = y.quality;
      plan(x, DupDrop, "three sectors, equal quality, not owned");
      plan(y, Kept, "three sectors, equal quality, owned");
      plan(z, DupDrop, "three sectors, equal quality, not owned");

      // three sectors, the highest quality stays against an owned track
      shared = none;
      for (int l = 2; l < 5; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b0011100, shared);
      x = place(ev, 0, ids, GuardOnly);
      ids_of(ids, 'b0111100, shared);
      y = place(ev, 1, ids, Owned);
      ids_of(ids, 'b1011110, shared);
      z = place(ev, 2, ids, GuardOnly);
      y.quality = $urandom_range(5);
      x.quality = y.quality + 1 + $urandom_range(5 - y.quality);
      z.quality = 7;
      plan(x, DupDrop, "three sectors, middle quality, not owned");
      plan(y, DupDrop, "three sectors, lowest quality, owned");
      plan(z, Kept, "three sectors, highest quality, not owned");

      // chain: x beats y, y beats z, x and z share one stub only
      shared = none;
      shared[0] = fresh_stub();
      shared[1] = fresh_stub();
      shared[6] = fresh_stub();
      ids_of(ids, 'b1000011, shared);
      x = place(ev, 0, ids, GuardOnly);
      shared[6] = -1;
      shared[4] = fresh_stub();
      shared[5] = fresh_stub();
      ids_of(ids, 'b1110011, shared);
      y = place(ev, 1, ids, GuardOnly);
      shared[6] = x.stub_id[6];
      shared[0] = -1;
      shared[1] = -1;
      ids_of(ids, 'b1110000, shared);
      z = place(ev, 3, ids, GuardOnly);
      y.quality = x.quality;
      z.quality = x.quality;
      plan(x, Kept, "chain of three, head");
      plan(y, DupDrop, "chain of three, middle");
      plan(z, Kept, "chain of three, tail beaten only by the dropped middle");

      // chain by quality against the address order, x beats y, y beats z
      shared = none;
      shared[2] = fresh_stub();
      shared[3] = fresh_stub();
      shared[0] = fresh_stub();
      ids_of(ids, 'b0001101, shared);
      x = place(ev, 7, ids, GuardOnly);
      shared[0] = -1;
      shared[5] = fresh_stub();
      shared[6] = fresh_stub();
      ids_of(ids, 'b1101100, shared);
      y = place(ev, 5, ids, GuardOnly);
      shared[0] = x.stub_id[0];
      shared[2] = -1;
      shared[3] = -1;
      ids_of(ids, 'b1100001, shared);
      z = place(ev, 4, ids, GuardOnly);
      x.quality = 7;
      y.quality = 6;
      z.quality = $urandom_range(5);
      plan(x, Kept, "chain of three by quality, head in the highest sector");
      plan(y, DupDrop, "chain of three by quality, middle");
      plan(z, Kept, "chain of three by quality, tail in the lowest sector");

      // layers outside a mask hold zero ids and never match
      shared = none;
      shared[2] = fresh_stub();
      ids_of(ids, 'b0000111, shared);
      x = place(ev, 6, ids, GuardOnly);
      ids_of(ids, 'b0011100, shared);
      y = place(ev, 7, ids, GuardOnly);
      plan(x, Kept, "one shared stub and zero ids outside the masks");
      plan(y, Kept, "one shared stub and zero ids outside the masks");

      // two of one sector and one owned track of the next eta sector
      shared = none;
      for (int l = 0; l < 3; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b0000111, shared);
      x = place(ev, 4, ids, Owned);
      y = place(ev, 4, ids, GuardOnly);
      z = place(ev, 6, ids, Owned);
      x.tanl = ev.eta[2];
      x.quality = z.quality;
      y.quality = z.quality;
      plan(x, DupDrop, "one sector, lower candidate, beaten by a higher sector");
      plan(y, DupDrop, "one sector, higher candidate");
      plan(z, Kept, "owned, beats two tracks of one sector at equal quality");
    end else if (variant == 1) begin
      // the higher quality beats an owned track, and at equal quality the owned track wins
      shared = none;
      shared[5] = fresh_stub();
      shared[6] = fresh_stub();
      ids_of(ids, 'b1110000, shared);
      x = place(ev, 2, ids, GuardOnly);
      ids_of(ids, 'b1100001, shared);
      y = place(ev, 3, ids, Owned);
      x.quality = 7;
      y.quality = $urandom_range(6);
      plan(x, Kept, "higher quality, not owned, beats an owned higher sector");
      plan(y, DupDrop, "owned, lower quality");
      shared = none;
      shared[5] = fresh_stub();
      shared[6] = fresh_stub();
      ids_of(ids, 'b1110000, shared);
      x = place(ev, 2, ids, GuardOnly);
      ids_of(ids, 'b1100001, shared);
      y = place(ev, 3, ids, Owned);
      y.quality = x.quality;
      plan(x, DupDrop, "equal quality, beaten by an owned higher sector");
      plan(y, Kept, "owned, beats a lower sector of equal quality");

      // four sectors, all outside their guard bands, the lowest stays
      shared = none;
      for (int l = 0; l < 7; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b1111111, shared);
      x = place(ev, 4, ids, Outside);
      y = place(ev, 5, ids, Outside);
      z = place(ev, 6, ids, Outside);
      w = place(ev, 7, ids, Outside);
      y.quality = x.quality;
      z.quality = x.quality;
      w.quality = x.quality;
      plan(x, Kept, "four sectors, equal quality, lowest, outside its guard band");
      plan(y, DupDrop, "four sectors, equal quality");
      plan(z, DupDrop, "four sectors, equal quality");
      plan(w, DupDrop, "four sectors, equal quality");

      // four sectors, none owned, the highest quality stays wherever it is
      shared = none;
      for (int l = 0; l < 7; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b1111111, shared);
      x = place(ev, 4, ids, Outside);
      y = place(ev, 5, ids, GuardOnly);
      z = place(ev, 6, ids, Outside);
      w = place(ev, 7, ids, GuardOnly);
      x.quality = 5;
      y.quality = 4;
      z.quality = 6;
      w.quality = 6;
      plan(x, DupDrop, "four sectors, lowest sector, lower quality");
      plan(y, DupDrop, "four sectors, lowest quality");
      plan(z, Kept, "four sectors, highest quality, lower address of a tie");
      plan(w, DupDrop, "four sectors, highest quality, higher address of a tie");

      // eta sectors two apart are never compared
      shared = none;
      for (int l = 0; l < 7; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b0111110, shared);
      x = place(ev, 0, ids, GuardOnly);
      y = place(ev, 5, ids, GuardOnly);
      plan(x, Kept, "eta two apart");
      plan(y, Kept, "eta two apart");

      // tracks of one sector are compared, the lower candidate stays
      shared = none;
      for (int l = 0; l < 7; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b1111110, shared);
      x = place(ev, 1, ids, GuardOnly);
      y = place(ev, 1, ids, GuardOnly);
      y.quality = x.quality;
      plan(x, Kept, "one sector, equal quality, lower candidate");
      plan(y, DupDrop, "one sector, equal quality, higher candidate");

      // tracks of one sector, the higher candidate of higher quality stays
      shared = none;
      for (int l = 3; l < 7; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b1111000, shared);
      x = place(ev, 6, ids, Owned);
      ids_of(ids, 'b1111001, shared);
      y = place(ev, 6, ids, Owned);
      x.quality = $urandom_range(6);
      y.quality = x.quality + 1;
      plan(x, DupDrop, "one sector, both owned, lower candidate of lower quality");
      plan(y, Kept, "one sector, both owned, higher candidate of higher quality");

      // one sector, equal quality, the owned higher candidate beats the lower one
      shared = none;
      shared[1] = fresh_stub();
      shared[4] = fresh_stub();
      ids_of(ids, 'b0010011, shared);
      x = place(ev, 3, ids, GuardOnly);
      ids_of(ids, 'b1011010, shared);
      y = place(ev, 3, ids, Owned);
      x.quality = y.quality;
      plan(x, DupDrop, "one sector, lower candidate not owned");
      plan(y, Kept, "one sector, higher candidate owned");

      // one sector, one shared stub is no duplicate
      shared = none;
      shared[2] = fresh_stub();
      ids_of(ids, 'b0000111, shared);
      x = place(ev, 7, ids, GuardOnly);
      ids_of(ids, 'b1100100, shared);
      y = place(ev, 7, ids, Owned);
      plan(x, Kept, "one sector, one shared stub, lower candidate");
      plan(y, Kept, "one sector, one shared stub, higher candidate");

      // stub id zero is an id like any other
      shared = none;
      shared[0] = 0;
      shared[3] = 0;
      ids_of(ids, 'b0001001, shared);
      x = place(ev, 2, ids, Owned);
      y = place(ev, 1, ids, Owned);
      x.quality = y.quality;
      plan(x, DupDrop, "shared stub id zero, both owned, higher sector");
      plan(y, Kept, "shared stub id zero, both owned, lower sector");

      // two seven-layer tracks need four shared stubs
      shared = none;
      for (int l = 0; l < 3; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b1111111, shared);
      x = place(ev, 0, ids, GuardOnly);
      ids_of(ids, 'b1111111, shared);
      y = place(ev, 3, ids, GuardOnly);
      plan(x, Kept, "seven layers, three shared stubs, no duplicate");
      plan(y, Kept, "seven layers, three shared stubs, no duplicate");
      shared = none;
      for (int l = 3; l < 7; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b1111111, shared);
      x = place(ev, 0, ids, GuardOnly);
      ids_of(ids, 'b1111111, shared);
      y = place(ev, 3, ids, GuardOnly);
      y.quality = x.quality;
      plan(x, Kept, "seven layers, four shared stubs, lower sector");
      plan(y, DupDrop, "seven layers, four shared stubs, higher sector");

      // the shorter track sets the threshold, five layers need three
      shared = none;
      shared[1] = fresh_stub();
      shared[2] = fresh_stub();
      ids_of(ids, 'b0011111, shared);
      x = place(ev, 4, ids, GuardOnly);
      ids_of(ids, 'b1111111, shared);
      y = place(ev, 6, ids, Outside);
      plan(x, Kept, "five and seven layers, two shared stubs, inside the guard band");
      plan(y, OwnerDrop, "five and seven layers, two shared stubs, outside the guard band");
      shared = none;
      for (int l = 4; l < 7; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b1111100, shared);
      x = place(ev, 4, ids, GuardOnly);
      ids_of(ids, 'b1111111, shared);
      y = place(ev, 6, ids, Outside);
      x.quality = 7;
      y.quality = $urandom_range(6);
      plan(x, Kept, "five and seven layers, three shared stubs, higher quality");
      plan(y, DupDrop, "five and seven layers, three shared stubs, lower quality");

      // six layers need three, four layers against seven need two
      shared = none;
      for (int l = 1; l < 4; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b0111111, shared);
      x = place(ev, 5, ids, GuardOnly);
      ids_of(ids, 'b1111110, shared);
      y = place(ev, 5, ids, GuardOnly);
      y.quality = x.quality;
      plan(x, Kept, "six layers, three shared stubs, lower candidate");
      plan(y, DupDrop, "six layers, three shared stubs, higher candidate");
      shared = none;
      shared[5] = fresh_stub();
      shared[6] = fresh_stub();
      ids_of(ids, 'b1100011, shared);
      x = place(ev, 7, ids, Owned);
      ids_of(ids, 'b1111111, shared);
      y = place(ev, 7, ids, GuardOnly);
      y.quality = x.quality;
      plan(x, Kept, "four and seven layers, two shared stubs, equal quality, owned");
      plan(y, DupDrop, "four and seven layers, two shared stubs, equal quality, not owned");

      // two two-layer tracks with one shared stub fall below the floor of two
      shared = none;
      shared[3] = fresh_stub();
      ids_of(ids, 'b0011000, shared);
      x = place(ev, 1, ids, GuardOnly);
      ids_of(ids, 'b0001100, shared);
      y = place(ev, 2, ids, Outside);
      plan(x, Kept, "two layers, one shared stub, inside the guard band");
      plan(y, OwnerDrop, "two layers, one shared stub, outside the guard band");
    end else begin
      // guard band edges of tracks with no duplicate
      for (int s = 0; s < 8; s++) begin
        for (int side = 0; side < 2; side++) begin
          int p = s % 2;
          ids_of(ids, 'b0010110, none);
          x = place(ev, s, ids, Owned);
          if (p == 0) x.phi0 = ev.phi_boundary + ev.phi_margin - 1 + side;
          else x.phi0 = ev.phi_boundary - ev.phi_margin - side;
          plan(x, side == 1 ? OwnerDrop : Kept, "phi guard edge");
          ids_of(ids, 'b1100010, none);
          y = place(ev, s, ids, Owned);
          if (s / 2 != 0) begin
            y.tanl = ev.eta[s/2-1] - ev.eta_margin - side;
            plan(y, side == 1 ? OwnerDrop : Kept, "lower eta guard edge");
          end
          ids_of(ids, 'b0001011, none);
          z = place(ev, s, ids, Owned);
          if (s / 2 != 3) begin
            z.tanl = ev.eta[s/2] + ev.eta_margin - 1 + side;
            plan(z, side == 1 ? OwnerDrop : Kept, "upper eta guard edge");
          end
        end
      end

      // both ends of the ownership test inside a duplicate pair
      shared = none;
      shared[1] = fresh_stub();
      shared[2] = fresh_stub();
      ids_of(ids, 'b0000110, shared);
      x = place(ev, 6, ids, Owned);
      x.phi0 = ev.phi_boundary - 1;
      y = place(ev, 7, ids, Owned);
      y.phi0 = ev.phi_boundary;
      y.quality = x.quality;
      plan(x, Kept, "owned at the phi boundary, lower sector");
      plan(y, DupDrop, "owned at the phi boundary, higher sector");
      shared[1] = fresh_stub();
      shared[2] = fresh_stub();
      ids_of(ids, 'b0000110, shared);
      x = place(ev, 4, ids, Owned);
      x.phi0 = ev.phi_boundary;
      y = place(ev, 5, ids, Owned);
      y.phi0 = ev.phi_boundary;
      y.quality = x.quality;
      plan(x, DupDrop, "just outside its own phi sector");
      plan(y, Kept, "owned at the phi boundary beats a lower sector");

      // an owned four-layer track against an unowned seven-layer track and its copy
      shared = none;
      shared[0] = fresh_stub();
      shared[1] = fresh_stub();
      ids_of(ids, 'b1100011, shared);
      x = place(ev, 2, ids, Owned);
      for (int l = 2; l < 7; l++) shared[l] = fresh_stub();
      ids_of(ids, 'b1111111, shared);
      y = place(ev, 3, ids, GuardOnly);
      z = place(ev, 5, ids, GuardOnly);
      x.quality = 3;
      y.quality = 6;
      z.quality = 6;
      plan(x, DupDrop, "quality first, owned four layers sharing two stubs with seven");
      plan(y, Kept, "quality first, seven layers inside the guard band");
      plan(z, DupDrop, "quality first, copy of the seven-layer track");

      // chain of four in address order, only neighbours are duplicates
      chain_of_four(ev, '{0, 1, 2, 3}, '{-1, -1, -1, -1});

      // chain of four by quality against the address order
      chain_of_four(ev, '{7, 6, 5, 4}, '{7, 6, 5, 4});
    end
    ev.predict();
    foreach (planned[n]) begin
      track_item t = planned[n].track;
      int fate = t.kept ? Kept : t.owner_drop ? OwnerDrop : t.dup_drop ? DupDrop : -1;
      if (fate != planned[n].fate) begin
        $fatal(1, "setup: %s, s%0d k%0d fate %0d, planned %0d", planned[n].what, t.sector, t.cand,
               fate, planned[n].fate);
      end
      directed_tracks[fate]++;
    end
    constellations += planned.size();
  endfunction

  initial begin : pipeline
    int first_start;
    int restart;
    int last_cycle;
    pipe_done = 0;
    flush = 0;
    flush_cycle = -1;
    sched_merge = '0;
    sched_rank = '0;
    sched_egress = '0;
    sched_merge_cfg = '0;
    sched_egress_desc = '0;
    line_merge_track = '0;
    sector_merge_flags = '0;
    vertex_result = '0;

    if (crc_model::check_value() !== 32'h0376_E6E7) $fatal(1, "crc model check value");

    first_start = 20;
    for (int n = 0; n < NumEvents; n++) begin
      automatic event_item ev = new(n, first_start + 36 * n);
      if (n % 4 == 1) begin
        directed_event(ev, (n / 4) % 3);
      end else begin
        ev.draw();
        ev.predict();
      end
      events.push_back(ev);
    end

    // cut event FlushEvent mid-frame and restart later
    flush_cycle = egress_start(events[FlushEvent]) + LatEgress + 10;
    mark_flush(flush_cycle);
    restart = flush_cycle + 45;
    push_drawn_events(NumEvents, RestartEvents, restart);
    foreach (events[i]) expect_event(events[i]);
    last_cycle = egress_start(events[$]) + LatEgress + 40;

    wait (rst_n === 1'b1);
    while (cycle < last_cycle) begin
      @(posedge clk);
      #1;
      drive_pipeline(cycle);
      @(negedge clk);
      check_pipeline(cycle);
    end
    pipe_done = 1;
  end

  // register file stimulus and checks
  regfile_model model;
  logic [63:0] lut_table[9][256];
  logic [63:0] lut_stored[9][256];
  bit lut_busy;
  bit lut_hold_off;
  bit reg_done;
  int lut_delay;
  bit increments_on;
  bit saturate_run;
  bit find_until_clear;
  int step_cycles;
  bit step_largest;

  // Geometry table stand-in. It takes the request in a free cycle, at once while
  // locked and after a random wait while unlocked, and acknowledges one cycle later.
  // A write stores the decoded code word in lut_stored, the table as the design
  // wrote it, and fails without storing when the word is uncorrectable. A read gives
  // its stored entry two cycles after the acknowledge and fails at random. The error
  // lines carry noise in every other cycle.
  bit lut_taken;
  int lut_request_cycles;
  int lut_data_wait;
  bit lut_data_valid;
  bit lut_read_bad;
  int lut_data_pair;
  logic [63:0] lut_data;

  always @(posedge clk) begin
    #1;
    lut_ack = '0;
    lut_rdata = {NumPairs{64'hDEAD_BEEF_0BAD_F00D}};
    lut_error = NumPairs'($urandom);
    lut_data_valid = 1'b0;
    if (lut_req.req === 1'b1) lut_request_cycles++;
    if (rst_n !== 1'b1) begin
      lut_taken = 0;
      lut_data_wait = 0;
    end
    if (lut_data_wait > 0) begin
      lut_data_wait--;
      if (lut_data_wait == 0) begin
        lut_data_valid = 1'b1;
        lut_rdata[lut_data_pair] = lut_data;
        lut_error[lut_data_pair] = lut_read_bad;
      end
    end
    if (lut_taken) begin
      lut_ack[lut_req.pair] = 1'b1;
      if (lut_req.write) begin
        logic [63:0] corrected;
        bit uncorrectable;
        uncorrectable = hsiao_model::decode(lut_req.wcode, corrected) == 2;
        lut_error[lut_req.pair] = uncorrectable;
        if (!uncorrectable) lut_stored[lut_req.pair][lut_req.index] = corrected;
      end else begin
        lut_data_wait = 2;
        lut_data_pair = int'(lut_req.pair);
        lut_read_bad = $urandom_range(5) == 0;
        lut_data = lut_read_bad ? {$urandom, $urandom} : lut_stored[lut_req.pair][lut_req.index];
      end
      lut_taken = 0;
    end else if (lut_req.req && !lut_busy && !lut_hold_off) begin
      if (lut_delay == 0 || locked) begin
        lut_taken = 1;
        lut_delay = $urandom_range(3);
      end else begin
        lut_delay--;
      end
    end
  end

  // timer and counter increments; the timer unlocks two cycles after the
  // re-lock pulse and starts its first period 19 cycles after a lock
  int period_phase;
  int unlock_in;
  always @(posedge clk) begin
    #1;
    if (unlock_in > 0) begin
      unlock_in--;
      if (unlock_in == 0) locked = 1'b0;
    end
    if (relock === 1'b1) unlock_in = 2;
    period_start = 1'b0;
    desc_valid = 1'b0;
    align_count = '0;
    bend_drop = '0;
    trunc_inc = '0;
    overflow_inc = '0;
    reject = '0;
    owner_drop = '0;
    dup_drop = '0;
    geom_ecc = '0;
    reset_upset = 1'b0;
    align_upset = 1'b0;
    sched_upset = 1'b0;
    geom_upset = '0;
    dist_upset = 1'b0;
    if (locked) begin
      period_phase = (period_phase + 1) % 36;
      period_start = (period_phase == 0);
      lut_busy = period_phase >= 2 && period_phase < 34;
    end else begin
      period_phase = 16;
      lut_busy = 1'b0;
    end
    if (period_phase == 5 && locked) begin
      desc_valid = 1'b1;
      desc.event_id = 16'($urandom);
    end
    if (increments_on) begin
      align_count.link_error = 90'({$urandom, $urandom, $urandom} & {$urandom, $urandom, $urandom});
      align_count.event_done = 1'($urandom_range(1));
      align_count.resync = 1'($urandom_range(1));
      align_count.lock = 1'($urandom_range(1));
      bend_drop = 9'($urandom);
      for (int s = 0; s < 8; s++) begin
        trunc_inc[s] = 4'($urandom_range(9));
      end
      overflow_inc = 8'($urandom);
      reject = 4'($urandom);
      owner_drop = 3'($urandom_range(4));
      dup_drop = 3'($urandom_range(4));
      for (int p = 0; p < 9; p++) begin
        geom_ecc[p].corrected = $urandom_range(7) == 0;
        geom_ecc[p].uncorrectable = $urandom_range(15) == 0;
        geom_ecc[p].index = 8'($urandom);
        geom_ecc[p].drop = $urandom_range(7) == 0;
        geom_ecc[p].sweep = $urandom_range(31) == 0;
      end
      reset_upset = $urandom_range(63) == 0;
      align_upset = $urandom_range(63) == 0;
      sched_upset = $urandom_range(63) == 0;
      geom_upset  = 9'($urandom) & 9'($urandom) & 9'($urandom) & 9'($urandom) & 9'($urandom);
      dist_upset  = $urandom_range(63) == 0;
    end
    if (saturate_run) begin
      bend_drop = '1;
      for (int s = 0; s < 8; s++) trunc_inc[s] = 4'd9;
      reject = '1;
      owner_drop = 3'd4;
      dup_drop = 3'd4;
      for (int p = 0; p < 9; p++) begin
        geom_ecc[p] = '{
            corrected: 1'b1,
            uncorrectable: 1'b1,
            index: 8'($urandom),
            drop: 1'b1,
            sweep: 1'b1
        };
      end
      sched_upset = 1'b1;
    end

    // one find in every cycle until a clear
    if (find_until_clear) begin
      geom_ecc[3].uncorrectable = 1'b1;
      geom_ecc[3].index = 8'hA5;
    end

    // every counter input at once, by one or by its largest increment
    if (step_cycles > 0) begin
      align_count.link_error = '1;
      align_count.event_done = 1'b1;
      align_count.resync = 1'b1;
      align_count.lock = 1'b1;
      overflow_inc = '1;
      bend_drop = step_largest ? '1 : 9'd1;
      for (int s = 0; s < 8; s++) trunc_inc[s] = step_largest ? 4'd9 : 4'd1;
      reject = step_largest ? '1 : 4'd1;
      owner_drop = step_largest ? 3'd4 : 3'd1;
      dup_drop = step_largest ? 3'd4 : 3'd1;
      for (int p = 0; p < 9; p++) begin
        if (step_largest || p == step_cycles % 9) begin
          geom_ecc[p] = '{
              corrected: 1'b1,
              uncorrectable: 1'b1,
              index: 8'(step_cycles),
              drop: 1'b1,
              sweep: 1'b1
          };
        end
      end
      case (step_largest ? 5 : step_cycles % 5)
        0: reset_upset = 1'b1;
        1: align_upset = 1'b1;
        2: sched_upset = 1'b1;
        3: geom_upset[step_cycles%9] = 1'b1;
        4: dist_upset = 1'b1;
        default: begin
          reset_upset = 1'b1;
          align_upset = 1'b1;
          sched_upset = 1'b1;
          geom_upset  = '1;
          dist_upset  = 1'b1;
        end
      endcase
      step_cycles--;
    end
  end

  // upsets injected into the held code word and into the copies
  bit upsets_on;
  bit own_upset;
  bit code_seen;
  int code_plan;
  int code_flips;
  logic [71:0] code_upsets;
  int copy_upsets;
  int code_upset_total;
  int table_writes;
  int table_reads;
  int failed_writes;
  int failed_reads;
  int refused_high_words;

  // model update and response check, mid-cycle
  always @(negedge clk) begin
    int kind;
    int a;
    bit access;
    bit error;
    bit table_op;
    bit expect_ready;
    bit table_fail;
    logic [31:0] expect_data;
    bit clear;
    if (rst_n === 1'b1) begin
      access = psel && penable;
      a = int'(paddr);
      kind = regfile_model::kind(a);
      error = (kind == 0) || (pwrite && (kind == 1 || pstrb != 4'hF ||
          (kind == 4 && !model.hold_full)));
      table_op = !error && (kind == 4 || (kind == 3 && !pwrite));
      expect_ready = access && (!table_op || (pwrite ? lut_ack[(((a&'hFFFC)-'h4000)/'h800)%16] :
          lut_data_valid));
      table_fail = table_op && (pwrite ? code_flips >= 2 : lut_read_bad);
      clear = 0;

      if (pready !== expect_ready)
        $fatal(1, "pready %b at cycle %0d, want %b", pready, cycle, expect_ready);
      if (pslverr !== (expect_ready && (error || table_fail))) begin
        $fatal(1, "pslverr %b at cycle %0d", pslverr, cycle);
      end

      // a table request only while a table access waits for it
      if (lut_req.req && !(access && table_op)) begin
        $fatal(1, "table request at cycle %0d without a table access", cycle);
      end

      // scrub enable from the cycle after its write
      if (scrub !== model.scrub) $fatal(1, "scrub enable %b at cycle %0d", scrub, cycle);

      // the register file's own disagreement, one cycle after the upset
      if (u_regfile.upset_q !== own_upset) begin
        $fatal(1, "register file upset bit %b at cycle %0d, want %b", u_regfile.upset_q, cycle,
               own_upset);
      end

      // configuration for an event starting now
      // the timer stand-in can still raise a period start in the cycle the lock drops, and an
      // unlocked timer starts no event, so that cycle is checked as unlocked below
      if (period_start && locked) begin
        bht_pkg::cfg_t want;
        if (model.pending) want = regfile_model::to_cfg(model.staging);
        else want = regfile_model::to_cfg(model.active);
        if (reg_cfg !== want) begin
          $display("model pending %0d", model.pending);
          $display("got  %h", reg_cfg);
          $display("want %h", want);
          $fatal(1, "event configuration at cycle %0d", cycle);
        end
      end
      if (!locked && reg_cfg !== regfile_model::to_cfg(model.active)) begin
        $fatal(1, "unlocked configuration at cycle %0d", cycle);
      end

      if (expect_ready && pwrite && kind == 4 && !model.hold_full && pstrb == 4'hF) begin
        refused_high_words++;
      end
      if (expect_ready && table_op) begin
        if (pwrite) table_writes++;
        else table_reads++;
        if (table_fail && pwrite) failed_writes++;
        if (table_fail && !pwrite) failed_reads++;
      end

      if (expect_ready) begin
        if (!pwrite || error) begin
          if (error || table_fail) expect_data = '0;
          else if (kind >= 3) begin
            automatic int pair = ((a & 'hFFFC) - 'h4000) / 'h800;
            automatic int entry = (((a & 'hFFFC) - 'h4000) % 'h800) / 8;
            expect_data = (kind == 4) ? lut_table[pair][entry][63:32] :
                lut_table[pair][entry][31:0];
          end else expect_data = model.read(a, locked);
          if (pwrite) expect_data = '0;
          if (prdata !== expect_data) begin
            $fatal(1, "read %h at cycle %0d got %h want %h", paddr, cycle, prdata, expect_data);
          end
        end
      end

      // a commit taking effect uses the staging values from before this cycle's write
      if (period_start && locked && model.pending) begin
        model.active  = model.staging;
        model.pending = 0;
      end

      if (expect_ready) begin
        if (pwrite && !error) begin
          if (kind == 3) begin
            model.hold = pwdata;
            model.hold_full = 1;
          end
          if (kind == 4) begin
            automatic int pair = ((a & 'hFFFC) - 'h4000) / 'h800;
            automatic int entry = (((a & 'hFFFC) - 'h4000) % 'h800) / 8;
            if (!lut_req.write || lut_req.pair != 4'(pair) || lut_req.index != 8'(entry) ||
                lut_req.wcode != (hsiao_model::encode(
                    {pwdata, model.hold}
                ) ^ code_upsets)) begin
              $fatal(1, "table write request at cycle %0d: %p pair %0d entry %0d hold %h", cycle,
                     lut_req, pair, entry, model.hold);
            end
            if (code_flips < 2) lut_table[pair][entry] = {pwdata, model.hold};
            if (lut_stored[pair][entry] !== lut_table[pair][entry]) begin
              $fatal(1, "table write at cycle %0d stored %h in pair %0d entry %0d, want %h", cycle,
                     lut_stored[pair][entry], pair, entry, lut_table[pair][entry]);
            end
          end
          if ((a & 'hFFFC) == 'h10) model.scrub = pwdata[0];
          if (a >= 'h100 && a < 'h140) begin
            model.staging[(a-'h100)/4] = pwdata & regfile_model::StageMask[(a-'h100)/4];
          end
          if ((a & 'hFFFC) == 'h8) begin
            if (pwdata[2]) clear = 1;
          end
        end
      end

      // commit, applied at a period start while locked and at once while unlocked
      if (expect_ready && pwrite && !error && (a & 'hFFFC) == 'h8 && pwdata[0]) begin
        if (locked) model.pending = 1;
        else model.active = model.staging;
      end

      // counters, the clear wins
      if (clear) begin
        model.clear_counters();
        find_until_clear = 0;
      end else begin
        for (int l = 0; l < 18; l++) begin
          for (int k = 0; k < 5; k++) begin
            model.link_count[l][k] =
                regfile_model::saturate(model.link_count[l][k] + align_count.link_error[l][k]);
          end
        end
        for (int s = 0; s < 8; s++) begin
          model.trunc_count[s] = regfile_model::saturate(model.trunc_count[s] + trunc_inc[s]);
          model.overflow_count[s] =
              regfile_model::saturate(model.overflow_count[s] + overflow_inc[s]);
        end
        model.bend_count   = regfile_model::saturate(model.bend_count + $countones(bend_drop));
        model.reject_count = regfile_model::saturate(model.reject_count + $countones(reject));
        model.owner_count  = regfile_model::saturate(model.owner_count + owner_drop);
        model.dup_count    = regfile_model::saturate(model.dup_count + dup_drop);
        model.event_count  = regfile_model::saturate(model.event_count + align_count.event_done);
        model.resync_count = regfile_model::saturate(model.resync_count + align_count.resync);
        model.lock_count   = regfile_model::saturate(model.lock_count + align_count.lock);
        for (int p = 8; p >= 0; p--) begin
          model.correction_count =
              regfile_model::saturate(model.correction_count + geom_ecc[p].corrected);
          model.uncorrectable_count =
              regfile_model::saturate(model.uncorrectable_count + geom_ecc[p].uncorrectable);
          model.table_drop_count =
              regfile_model::saturate(model.table_drop_count + geom_ecc[p].drop);
          model.sweep_count = regfile_model::saturate(model.sweep_count + geom_ecc[p].sweep);
          if (geom_ecc[p].uncorrectable) begin
            model.table_error = {1'b1, 19'b0, 4'(p), geom_ecc[p].index};
          end
        end
        if (reset_upset || align_upset || sched_upset || geom_upset != '0 || dist_upset ||
            own_upset) begin
          model.upset_count = regfile_model::saturate(model.upset_count + 1);
        end
      end
      if (desc_valid) model.last_event_id = desc.event_id;

      // upsets, injected after the model has taken this cycle
      if (expect_ready) begin
        code_upsets = '0;
        code_flips  = 0;
      end
      if (lut_req.req && !code_seen) code_plan = upsets_on ? ($urandom_range(3) + 1) / 2 : 0;
      if (lut_req.req && lut_req.write && code_seen && !lut_ack[lut_req.pair] &&
          code_flips < code_plan) begin
        flip_code();
      end
      code_seen = lut_req.req;
      own_upset = 0;
      if (upsets_on && $urandom_range(15) == 0) begin
        flip_copy();
        own_upset = 1;
      end
    end else begin
      own_upset   = 0;
      code_seen   = 0;
      code_upsets = '0;
      code_flips  = 0;
    end
  end

  // one bit of the held code word, never in the request's first cycle, where the
  // checker compares it, nor in its acknowledge, after the table has decoded it
  function automatic void flip_code();
    int b;
    do b = $urandom_range(71); while (code_upsets[b]);
    code_upsets[b] = 1'b1;
    code_flips++;
    code_upset_total++;
    u_regfile.wcode_q[b] = ~u_regfile.wcode_q[b];
  endfunction

  // one bit of one copy of a protected register
  `define BHT_FLIP_COPY(wrapper) \
  case (copy) \
    0: wrapper.copy0_q[bit_index%$bits(wrapper.copy0_q)] ^= 1'b1; \
    1: wrapper.copy1_q[bit_index%$bits(wrapper.copy1_q)] ^= 1'b1; \
    default: wrapper.copy2_q[bit_index%$bits(wrapper.copy2_q)] ^= 1'b1; \
  endcase

  function automatic void flip_copy();
    int copy;
    int bit_index;
    copy = $urandom_range(2);
    bit_index = $urandom_range(1 << 20);
    case ($urandom_range(
        7
    ))
      0: `BHT_FLIP_COPY(u_regfile.u_tmr_staging)
      1: `BHT_FLIP_COPY(u_regfile.u_tmr_active)
      2: `BHT_FLIP_COPY(u_regfile.u_tmr_pending)
      3: `BHT_FLIP_COPY(u_regfile.u_tmr_scrub)
      4: `BHT_FLIP_COPY(u_regfile.u_tmr_hold)
      5: `BHT_FLIP_COPY(u_regfile.u_tmr_request_valid)
      6: `BHT_FLIP_COPY(u_regfile.u_tmr_hold_full)
      default: `BHT_FLIP_COPY(u_regfile.u_tmr_request_fields)
    endcase
    copy_upsets++;
  endfunction

  `undef BHT_FLIP_COPY



  // re-lock pulse one cycle after its access
  bit relock_due;
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (relock !== relock_due) $fatal(1, "relock pulse at cycle %0d", cycle);
      relock_due = psel && penable && pready && pwrite && !pslverr && paddr == 16'h0008 &&
          pwdata[1];
    end else begin
      relock_due = 0;
    end
  end

  bit apb_error;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb = 4'hF);
    int waited;
    @(posedge clk);
    #2;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'($urandom);
    pstrb = strb;
    @(posedge clk);
    #2;
    penable = 1'b1;
    waited  = 0;
    @(negedge clk);
    while (pready !== 1'b1) begin
      waited++;
      if (waited > 40) $fatal(1, "access to %h took over a period", addr);
      @(negedge clk);
    end
    apb_error = pslverr;
    @(posedge clk);
    #2;
    psel = 1'b0;
    penable = 1'b0;
    paddr = 16'($urandom);
    pwdata = $urandom;
  endtask

  function automatic logic [15:0] random_addr();
    case ($urandom_range(
        9
    ))
      0: return 16'h0100 + 16'(4 * $urandom_range(15));
      1: return 16'h0200 + 16'(4 * $urandom_range(15));
      2: return 16'h0400 + 16'(32 * $urandom_range(18) + 4 * $urandom_range(7));
      3: return 16'h0800 + 16'(4 * $urandom_range(28));
      4: return 16'h4000 + 16'('h800 * $urandom_range(9) + 4 * $urandom_range(511));
      5: return 16'(4 * $urandom_range(6));
      6: return 16'($urandom) & 'hFFFC;
      7: return 16'h0008;
      default: return 16'h0100 + 16'(4 * $urandom_range(15));
    endcase
  endfunction

  initial begin : registers
    reg_done = 0;
    model = new();
    model.reset();
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    locked = 0;
    increments_on = 0;
    saturate_run = 0;
    find_until_clear = 0;
    step_cycles = 0;
    step_largest = 0;
    period_phase = 16;
    unlock_in = 0;
    lut_taken = 0;
    lut_data_wait = 0;
    lut_read_bad = 0;
    lut_delay = 0;
    upsets_on = 0;
    own_upset = 0;
    code_seen = 0;
    code_plan = 0;
    code_flips = 0;
    code_upsets = '0;
    copy_upsets = 0;
    code_upset_total = 0;
    table_writes = 0;
    table_reads = 0;
    failed_writes = 0;
    failed_reads = 0;
    refused_high_words = 0;
    desc = '0;
    lut_hold_off = 0;
    foreach (lut_table[p, i]) lut_table[p][i] = {$urandom, $urandom};
    lut_stored = lut_table;

    // access pending when reset ends completes in the first cycle out of reset
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    psel   = 1'b1;
    paddr  = 16'h0000;
    pwrite = 1'b0;
    @(posedge clk);
    #2;
    penable = 1'b1;
    @(negedge clk);
    if (pready !== 1'b0) $fatal(1, "pready in reset");
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(negedge clk);
    if (pready !== 1'b1 || prdata !== 32'h4248_5401) $fatal(1, "first access out of reset");
    @(posedge clk);
    #2;
    psel = 1'b0;
    penable = 1'b0;

    // unlocked: commits apply at once
    apb(1, 16'h0104, 32'h1234_5678);
    apb(0, 16'h0104, 0);
    apb(0, 16'h0204, 0);
    apb(1, 16'h0008, 32'h1);
    apb(0, 16'h0204, 0);
    apb(1, 16'h0104, 32'h1234_5678, 4'h7);
    apb(1, 16'h0000, 32'h0);
    apb(0, 16'h0004, 0);

    // scrub enable, and no table error before a find
    apb(0, 16'h0010, 0);
    apb(1, 16'h0010, 32'hFFFF_FFFF);
    apb(0, 16'h0010, 0);
    apb(1, 16'h0010, 32'h2);
    apb(1, 16'h0010, 32'h1, 4'h1);
    apb(0, 16'h0010, 0);
    apb(1, 16'h0014, 32'h1);
    apb(0, 16'h0014, 0);

    // a high-word table write before any low word fails and writes nothing
    begin
      automatic logic [63:0] entry = lut_table[7][200];
      table_write(16'h4000 + 16'('h800 * 7 + 8 * 200 + 4), 32'h3333_0001, 1,
                  "high word before any low word");
      expect_entry(7, 200, entry, "high word before any low word");
    end

    // table writes and reads, unlocked, with upsets
    upsets_on = 1;
    for (int n = 0; n < 40; n++) begin
      automatic
      logic [15:0]
      addr = 16'h4000 + 16'('h800 * $urandom_range(
          8
      ) + 8 * $urandom_range(
          255
      ));
      apb(1, addr, $urandom);
      apb(1, addr + 4, $urandom);
      apb(0, addr, 0);
      apb(0, addr + 4, 0);
    end

    // locked with traffic: random accesses, commits at every phase
    locked = 1;
    increments_on = 1;
    for (int n = 0; n < 3000; n++) begin
      automatic logic [15:0] addr = random_addr();
      automatic bit write = 1'($urandom_range(1));
      automatic logic [31:0] data = $urandom;
      automatic logic [3:0] strb = ($urandom_range(15) == 0) ? 4'($urandom) : 4'hF;
      if (addr == 16'h0008)
        data = {29'b0, $urandom_range(1) == 1 && n % 97 == 0, 1'b0, $urandom_range(1) == 1};
      apb(write, addr, data, strb);
      if (n % 7 == 0) repeat ($urandom_range(40)) @(posedge clk);
      if (unlock_in > 0 || !locked) begin
        repeat (30) @(posedge clk);
        #1;
        locked = 1;
      end
    end

    upsets_on = 0;
    apb(1, 16'h0008, 32'h2);
    repeat (30) @(posedge clk);
    #1;
    locked = 1;

    // commits in consecutive periods
    for (int n = 0; n < 6; n++) begin
      apb(1, 16'h0100 + 16'(4 * $urandom_range(15)), $urandom);
      apb(1, 16'h0008, 32'h1);
      repeat (30) @(posedge clk);
    end

    // unlock with a commit pending
    apb(1, 16'h0108, $urandom);
    apb(1, 16'h0008, 32'h1);
    apb(1, 16'h0008, 32'h2);
    repeat (2) @(posedge clk);
    apb(0, 16'h000C, 0);
    apb(0, 16'h0208, 0);

    // saturation and clear
    increments_on = 0;
    saturate_run  = 1;
    repeat (7300) @(posedge clk);
    for (int s = 0; s < 8; s++) apb(0, 16'h0800 + 16'(4 * s), 0);
    apb(0, 16'h0840, 0);
    apb(0, 16'h0848, 0);
    for (int a = 'h858; a <= 'h86C; a += 4) apb(0, 16'(a), 0);
    apb(0, 16'h0014, 0);
    apb(1, 16'h0008, 32'h4);
    apb(0, 16'h0014, 0);
    saturate_run = 0;
    apb(0, 16'h0840, 0);
    apb(0, 16'h0800, 0);
    apb(0, 16'h0858, 0);
    apb(0, 16'h0868, 0);
    apb(0, 16'h0014, 0);

    // a clear in the cycle of a find wins
    find_until_clear = 1;
    apb(0, 16'h0014, 0);
    apb(1, 16'h0008, 32'h4);
    apb(0, 16'h0014, 0);
    apb(0, 16'h0860, 0);

    // the commit left pending applies at the first period start after the next lock
    apb(0, 16'h000C, 0);
    apb(1, 16'h010C, $urandom);
    @(posedge clk);
    #1;
    locked = 1;
    repeat (3) apb(0, 16'h020C, 0);
    repeat (40) @(posedge clk);
    apb(0, 16'h000C, 0);
    apb(0, 16'h020C, 0);
    reg_done = 1;
  end

  always @(negedge rst_n) begin
    if (model != null) model.reset();
  end

  task automatic run_pipeline(int last_cycle);
    while (cycle < last_cycle) begin
      @(posedge clk);
      #1;
      if (rst_n === 1'b1) begin
        drive_pipeline(cycle);
      end else begin
        sched_merge = '0;
        sched_rank = '0;
        sched_egress = '0;
        line_merge_track = '0;
        vertex_result = '0;
        flush = 1'b0;
      end
      @(negedge clk);
      check_pipeline(cycle);
    end
  endtask

  // count drawn events one period apart, numbered from first_index
  task automatic push_drawn_events(int first_index, int count, int first_start);
    for (int n = 0; n < count; n++) begin
      automatic event_item ev = new(first_index + n, first_start + 36 * n);
      ev.draw();
      ev.predict();
      events.push_back(ev);
    end
  endtask

  // events and expectations of the previous case
  task automatic clear_expected();
    events.delete();
    expected_word.delete();
    expected_ctrl.delete();
    expected_drop.delete();
    expected_dup.delete();
    expected_vertex.delete();
    ignore_drops.delete();
  endtask

  // reset in the middle of a frame, with an access waiting across it
  task automatic reset_in_traffic();
    int first_start;
    int restart;
    int last_cycle;
    clear_expected();
    flush_cycle = -1;
    first_start = cycle + 10;
    push_drawn_events(0, 5, first_start);
    reset_cycle = egress_start(events[2]) + LatEgress + 17;
    restart = reset_cycle + 40;
    push_drawn_events(5, 4, restart);
    foreach (events[i]) expect_event(events[i]);
    last_cycle = egress_start(events[$]) + LatEgress + 40;

    fork
      run_pipeline(last_cycle);
      begin
        increments_on = 1;
        apb(1, 16'h0104, 32'h0F0F_0F0F);
        apb(1, 16'h0008, 32'h1);
        apb(1, 16'h4000, 32'h1);
        wait (cycle == reset_cycle - 2);
        apb(0, 16'h0104, 0);
        apb(0, 16'h0204, 0);
        apb(0, 16'h084C, 0);
        apb(1, 16'h4004, 32'h2);
        apb(0, 16'h4000, 0);
      end
      begin
        wait (cycle == reset_cycle);
        #3;
        reset_pulse(0);
      end
    join
  endtask

  // A flush at each step of one event's way through the merger and the egress, then new
  // events. A flush in the decision cycle or the rank base cycle must leave the outcome bits
  // and the rank bases as they were, because the flushed event is never ranked.
  task automatic flush_at(int offset);
    int first_start;
    int restart;
    int last_cycle;
    event_item cut;
    logic [1:0][MaxTracks-1:0] valid_before;
    logic [7:0][7:0] base_before;
    clear_expected();
    reset_cycle = -1;
    first_start = cycle + 10;
    push_drawn_events(0, 3, first_start);
    cut = events[2];
    flush_cycle = cut.intake_start + offset;
    mark_flush(flush_cycle);
    restart = flush_cycle + 45;
    push_drawn_events(3, 3, restart);
    foreach (events[i]) expect_event(events[i]);
    last_cycle = egress_start(events[$]) + LatEgress + 40;

    fork
      run_pipeline(last_cycle);
      begin
        wait (cycle == flush_cycle);
        @(negedge clk);
        valid_before = u_merger.u_intake.buffer_valid_q;
        base_before  = u_merger.u_intake.base_q;
        @(negedge clk);
        if (u_merger.u_intake.buffer_valid_q !== valid_before) begin
          $fatal(1, "flush at intake step %0d: outcome bits of the flushed event were written",
                 offset);
        end
        if (u_merger.u_intake.base_q !== base_before) begin
          $fatal(1, "flush at intake step %0d: rank bases of the flushed event were written",
                 offset);
        end
      end
    join
    flushes_checked++;
  endtask

  // A table write with its expected outcome. A refused write must raise no table
  // request.
  task automatic table_write(input logic [15:0] addr, input logic [31:0] data, input bit fail,
                             input string what);
    int requests;
    requests = lut_request_cycles;
    apb(1, addr, data);
    @(posedge clk);
    #2;
    if (apb_error !== fail) $fatal(1, "%s: PSLVERR %b, want %b", what, apb_error, fail);
    if (fail && lut_request_cycles != requests) $fatal(1, "%s: table request raised", what);
  endtask

  // The entry that the stand-in stored from the design's write requests must equal
  // want, and so must the model's entry, which both read-backs are compared with.
  task automatic expect_entry(input int pair, input int entry, input logic [63:0] want,
                              input string what);
    if (lut_stored[pair][entry] !== want) begin
      $fatal(1, "%s: pair %0d entry %0d written as %h, want %h", what, pair, entry,
             lut_stored[pair][entry], want);
    end
    if (lut_table[pair][entry] !== want) begin
      $fatal(1, "%s: model of pair %0d entry %0d holds %h, want %h", what, pair, entry,
             lut_table[pair][entry], want);
    end
    apb(0, 16'h4000 + 16'('h800 * pair + 8 * entry), 0);
    apb(0, 16'h4004 + 16'('h800 * pair + 8 * entry), 0);
  endtask

  // the reset falls 3 ns after the next edge, or at once without align
  task automatic reset_pulse(input bit align = 1'b1);
    if (align) begin
      @(posedge clk);
      #3;
    end
    rst_n  = 1'b0;
    locked = 1'b0;
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // a reset empties the holding register, also under a high-word write held over it
  task automatic table_writes_after_reset();
    logic [15:0] low;
    logic [63:0] entry;
    int requests;
    int waited;
    low = 16'h4000 + 16'('h800 * 4 + 8 * 33);

    table_write(low, 32'h1111_0001, 0, "low word of a pair");
    table_write(low + 4, 32'h2222_0001, 0, "high word of a pair");
    entry = 64'h2222_0001_1111_0001;
    expect_entry(4, 33, entry, "pair of words");

    table_write(low, 32'h1111_0002, 0, "low word before a reset");
    reset_pulse();
    table_write(low + 4, 32'h2222_0002, 1, "high word after a reset");
    expect_entry(4, 33, entry, "high word after a reset");

    // reset in the first access cycle, before the table request
    table_write(low, 32'h1111_0003, 0, "low word before a held high word");
    fork
      table_write(low + 4, 32'h2222_0003, 1, "high word held over a reset");
      begin
        wait (psel && penable);
        #1;
        reset_pulse(0);
      end
    join
    expect_entry(4, 33, entry, "high word held over a reset");

    // reset with the table request raised and not acknowledged
    table_write(low, 32'h1111_0005, 0, "low word before a pending high word");
    lut_hold_off = 1;
    fork
      apb(1, low + 4, 32'h2222_0005);
      begin
        waited = 0;
        while (lut_req.req !== 1'b1) begin
          @(posedge clk);
          #1;
          waited++;
          if (waited > 8) $fatal(1, "high word pending over a reset: no table request");
        end
        reset_pulse();
        requests = lut_request_cycles;
        @(negedge clk);
        if (pready !== 1'b1 || pslverr !== 1'b1) begin
          $fatal(1, "high word pending over a reset: PREADY %b PSLVERR %b after the reset", pready,
                 pslverr);
        end
      end
    join
    lut_hold_off = 0;
    repeat (4) @(posedge clk);
    if (lut_request_cycles != requests) begin
      $fatal(1, "high word pending over a reset: table request after the reset");
    end
    expect_entry(4, 33, entry, "high word pending over a reset");

    table_write(low, 32'h1111_0004, 0, "low word after a reset");
    table_write(low + 4, 32'h2222_0004, 0, "high word after a reset and a low word");
    expect_entry(4, 33, 64'h2222_0004_1111_0004, "pair after a reset");
  endtask

  // reads every counter and checks that the model, which each read was compared with, holds want
  task automatic check_counters(int want, string when);
    logic [15:0] addresses[$];
    for (int l = 0; l < 18; l++) begin
      for (int k = 0; k < 5; k++) addresses.push_back(16'h0400 + 16'(32 * l + 4 * k));
    end
    for (int a = 'h800; a <= 'h86C; a += 4) addresses.push_back(16'(a));
    foreach (addresses[i]) begin
      apb(0, addresses[i], 0);
      if (model.read(int'(addresses[i]), locked) !== 32'(want)) begin
        $fatal(1, "counter %h %s reads %0d, want %0d", addresses[i], when, model.read(
               int'(addresses[i]), locked), want);
      end
    end
  endtask

  // raises every counter input in each of cycles consecutive cycles
  task automatic step_counters(int cycles, bit largest);
    @(posedge clk);
    step_largest = largest;
    step_cycles  = cycles;
    wait (step_cycles == 0);
    @(posedge clk);
  endtask

  // Every counter is raised by one per cycle, the fastest that the once-per-event counters
  // take, so 65,534 cycles bring all 113 to one below the top. The multi-increment counters
  // then cross the top with their largest increments.
  int count_cycles;
  task automatic count_to_saturation();
    int first_cycle;
    increments_on = 0;
    @(negedge clk);
    pipe_stopped = 1'b1;
    first_cycle  = cycle;
    apb(1, 16'h0008, 32'h4);
    check_counters(0, "after the clear");
    step_counters(65534, 0);
    check_counters(65534, "one below the top");
    step_counters(1, 1);
    check_counters(65535, "at the top");
    step_counters(100, 1);
    check_counters(65535, "100 cycles past the top");
    apb(1, 16'h0008, 32'h4);
    check_counters(0, "cleared at the top");
    step_counters(2, 0);
    check_counters(2, "two cycles after the clear");
    count_cycles = cycle - first_cycle;
  endtask

  initial begin
    wait (pipe_done && reg_done);
    reset_in_traffic();
    // intake start, mid-intake, last step, decision, rank bases, rank start, mid-ranking,
    // egress start and mid-frame
    foreach (FlushOffsets[i]) flush_at(FlushOffsets[i]);
    table_writes_after_reset();
    count_to_saturation();
    $display(
        "backend: %0d events, %0d kept, %0d ownership drops, %0d duplicate removals, %0d kept tracks on the vertex lanes",
        planned_events, planned_kept, planned_owner, planned_dup, vertex_tracks);
    $display(
        "  directed duplicate cases: %0d tracks, %0d kept, %0d ownership drops, %0d duplicate removals",
        constellations, directed_tracks[Kept], directed_tracks[OwnerDrop],
        directed_tracks[DupDrop]);
    $display("  flushes at %0d steps of an event, each followed by new events", flushes_checked);
    $display("  %0d high-word table writes refused for an empty holding register",
             refused_high_words);
    $display(
        "  every counter stepped to 65535, held there and counted again after a clear in %0d cycles",
        count_cycles);
    $display(
        "  table accesses: %0d writes (%0d failed), %0d reads (%0d failed), %0d upsets of held code words, %0d of register copies",
        table_writes, failed_writes, table_reads, failed_reads, code_upset_total, copy_upsets);
    $display("TEST PASSED");
    $finish;
  end

endmodule
