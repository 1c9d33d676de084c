// model arithmetic mixes int and longint on purpose, and class members defeat the usage check
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
// verilator lint_off DECLFILENAME
package tb_model_pkg;
  `include "model/bht_model.svh"
endpackage

module tb_model;
  import tb_model_pkg::*;

  localparam int Watchdog = 100000;
  localparam int Skew = 8;
  localparam int NoStub = 1 << 30;

  class model_test;
    bht_model model;
    longint cycle;
    bht_out_frame seen[$];
    int checks;

    function void expect_equal(longint got, longint want, string what);
      checks++;
      if (got != want) $fatal(1, "%s: got %0h, expected %0h", what, got, want);
    endfunction

    // crc check value and word-wise update
    function void test_crc();
      string text;
      bit [31:0] crc;
      bit [31:0] by_bytes;
      bit [63:0] words[3];
      text = "123456789";
      crc  = 32'hFFFF_FFFF;
      for (int i = 0; i < text.len(); i++) crc = bht_model_crc::add_byte(crc, text[i]);
      expect_equal(crc, 32'h0376_E6E7, "crc of 123456789");

      words = '{64'h3132_3334_3536_3738, 64'h39A5_5AC3_0F00_FF11, 64'hDEAD_BEEF_0123_4567};
      crc = 32'hFFFF_FFFF;
      by_bytes = 32'hFFFF_FFFF;
      foreach (words[i]) begin
        crc = bht_model_crc::add_word(crc, words[i]);
        for (int b = 7; b >= 0; b--) by_bytes = bht_model_crc::add_byte(by_bytes, words[i][8*b+:8]);
      end
      expect_equal(crc, by_bytes, "crc of words against bytes");

      // the crc appended to its message leaves a zero remainder
      expect_equal(bht_model_crc::add_bits(crc, {32'b0, crc}, 32), 0, "crc residue");

      crc = 32'hFFFF_FFFF;
      crc = bht_model_crc::add_word(crc, 64'h3132_3334_3536_3738);
      crc = bht_model_crc::add_bits(crc, 64'h39, 8);
      expect_equal(crc, 32'h0376_E6E7, "crc of 123456789 as a word and a byte");
    endfunction

    // bins of one stub, worked by hand
    function void test_bins();
      int row;
      int residual;
      int phi;
      int z;
      int radius;
      int layer;
      int col_lo;
      int col_hi;
      bit valid;
      int cols[4] = '{15, 16, 0, 31};
      int rows[4] = '{16, 15, 29, 3};
      int residuals[4] = '{1260, 1940, -748, -148};
      foreach (cols[i]) begin
        valid = bht_model_engine::bin_at(100, 1000, 7000, cols[i], row, residual);
        expect_equal(valid, 1, "bin valid");
        expect_equal(row, rows[i], "bin row");
        expect_equal(residual, residuals[i], "bin residual");
      end
      valid = bht_model_engine::bin_at(-3000, 2000, 7000, 31, row, residual);
      expect_equal(valid, 0, "bin below the array");

      // bend range: b = 3, scale 10, tolerance 32 gives columns 16 to 17
      valid = bht_model_engine::geometry(
          geom_entry(
              1, 2, 840, 100, 16, 0, 0, 10
          ),
          stub_word(
              0, 20, 0, 3
          ),
          32,
          phi,
          z,
          radius,
          layer,
          col_lo,
          col_hi
      );
      expect_equal(valid, 1, "stub kept");
      expect_equal(col_lo, 16, "col_lo");
      expect_equal(col_hi, 17, "col_hi");
      expect_equal(phi, 120, "phi");
      expect_equal(layer, 2, "layer");

      // b = -16, scale -32 gives columns 31 to 31
      valid = bht_model_engine::geometry(
          geom_entry(
              1, 0, 400, 16383, 255, -5, 3, -32
          ),
          stub_word(
              0, 1023, 31, -16
          ),
          32,
          phi,
          z,
          radius,
          layer,
          col_lo,
          col_hi
      );
      expect_equal(valid, 1, "steep stub kept");
      expect_equal(col_lo, 31, "steep col_lo");
      expect_equal(col_hi, 31, "steep col_hi");
      expect_equal(phi, (16383 + (1023 * 255 >> 4)) % 16384, "phi wraps");
      expect_equal(z, 88, "z");

      // tolerance 0 and an estimate between columns leaves the range empty
      valid = bht_model_engine::geometry(
          geom_entry(
              1, 0, 400, 0, 0, 0, 0, 1
          ),
          stub_word(
              0, 0, 0, 1
          ),
          0,
          phi,
          z,
          radius,
          layer,
          col_lo,
          col_hi
      );
      expect_equal(valid, 0, "bend filter");
      valid = bht_model_engine::geometry(
          geom_entry(
              1, 7, 400, 0, 0, 0, 0, 0
          ),
          stub_word(
              0, 0, 0, 0
          ),
          32,
          phi,
          z,
          radius,
          layer,
          col_lo,
          col_hi
      );
      expect_equal(valid, 0, "layer 7");
    endfunction

    function void set_plateau(bht_model_engine engine, int rows[], int cols[]);
      bht_model_copy_t unused;
      engine.clear_bins();
      foreach (rows[i]) begin
        engine.bin_mask[32*rows[i]+cols[i]]  = 7'h1F;
        engine.bin_count[32*rows[i]+cols[i]] = 5;
        engine.touched.push_back(32 * rows[i] + cols[i]);
      end
    endfunction

    function void test_peaks();
      bht_model_engine engine;
      engine = new(1'b0, 1'b0);

      set_plateau(engine, '{10, 10, 9, 9}, '{4, 5, 6, 7});
      engine.find_peaks(5);
      expect_equal(engine.peaks.size(), 1, "staircase peak count");
      expect_equal(engine.peaks[0], 32 * 9 + 7, "staircase peak");

      set_plateau(engine, '{10, 10, 11}, '{10, 12, 11});
      engine.find_peaks(5);
      expect_equal(engine.peaks.size(), 2, "crossing peak count");
      expect_equal(engine.peaks[0], 32 * 10 + 12, "crossing first peak");
      expect_equal(engine.peaks[1], 32 * 10 + 10, "crossing second peak");

      set_plateau(engine, '{4, 4, 5, 5}, '{20, 21, 20, 21});
      engine.find_peaks(5);
      expect_equal(engine.peaks.size(), 1, "square peak count");
      expect_equal(engine.peaks[0], 32 * 4 + 21, "square peak");

      set_plateau(engine, '{4}, '{20});
      engine.find_peaks(6);
      expect_equal(engine.peaks.size(), 0, "below threshold");

      // 17 isolated peaks keep the first 16 in comparator order
      begin
        int rows[17];
        int cols[17];
        foreach (rows[i]) begin
          rows[i] = 2 * (i / 8);
          cols[i] = 2 * (i % 8);
        end
        set_plateau(engine, rows, cols);
      end
      engine.find_peaks(5);
      expect_equal(engine.overflow, 1, "overflow");
      expect_equal(engine.peaks.size(), 16, "kept peaks");
      expect_equal(engine.peaks[0], 32 * 0 + 14, "first peak of overflow");
      expect_equal(engine.peaks[15], 32 * 2 + 0, "last kept peak");
      engine.clear_bins();
    endfunction

    function void test_ranking();
      bht_model_engine engine;
      bht_model_track_t track;
      int qualities[5] = '{3, 5, 3, 5, 4};
      int ranks[5] = '{3, 0, 4, 1, 2};
      engine = new(1'b0, 1'b0);
      track  = '{default: 0};
      foreach (qualities[i]) begin
        track.quality = qualities[i];
        track.cand = i;
        engine.kept.push_back(track);
      end
      engine.rank_kept();
      foreach (ranks[i]) expect_equal(engine.rank_of[i], ranks[i], "rank");
    endfunction

    // regression on two layers and the vertex histogram, worked by hand
    function void test_fit_and_vertex();
      bht_model_engine engine;
      bht_model_cfg cfg;
      bht_model_track_t track;
      bit [31:0] words[16];
      bit fitted;
      for (int i = 0; i < 16; i++) words[i] = bht_model::stage_reset(i);
      cfg = new(words);
      engine = new(1'b1, 1'b1);
      engine.peaks.delete();
      engine.peaks.push_back(32 * 20 + 16);
      for (int l = 0; l < 7; l++) engine.kept_n[0][l] = 0;
      engine.kept_n[0][0] = 1;
      engine.kept_y[0][0][0] = 100;
      engine.kept_z[0][0][0] = 200;
      engine.kept_n[0][6] = 2;
      engine.kept_y[0][6][0] = 1500;
      engine.kept_z[0][6][0] = -7;
      engine.kept_y[0][6][1] = 100;
      engine.kept_z[0][6][1] = 1080;
      track = '{default: 0};
      cfg.min_layers = 2;
      fitted = engine.fit_track(cfg, 1, 0, track);
      expect_equal(fitted, 1, "two-layer fit");
      expect_equal(track.z0, 0, "fit z0");
      expect_equal(track.tanl, 256, "fit tan lambda");
      expect_equal(track.qpt, 8, "fit q/pt");
      expect_equal(track.phi0, 12288 + 256 * 4 + 134, "fit phi0");
      expect_equal(track.mask, 7'h41, "fit mask");
      expect_equal(track.quality, 2, "fit quality");
      cfg.min_layers = 3;
      expect_equal(engine.fit_track(cfg, 1, 0, track), 0, "fit below min_layers");
      cfg.min_layers = 2;
      cfg.residual_cut = 10;
      engine.kept_y[0][6][1] = 111;
      expect_equal(engine.fit_track(cfg, 1, 0, track), 0, "residual cut");

      engine.kept.delete();
      track = '{default: 0};
      track.z0 = 0;
      track.qpt = 8;
      engine.kept.push_back(track);
      track.z0  = 8;
      track.qpt = -256;
      engine.kept.push_back(track);
      track.z0  = -1024;
      track.qpt = 0;
      engine.kept.push_back(track);
      engine.find_vertex(cfg);
      expect_equal(engine.vertex_tagged, 1, "vertex tagged");
      expect_equal(engine.vertex_bin, 0, "vertex tie to the lowest bin");
      expect_equal(engine.kept[0].primary, 0, "far track pile-up");
      expect_equal(engine.kept[2].primary, 1, "vertex track primary");
    endfunction

    // first estimate through the outermost single-stub layers, worked by hand
    function void test_first_estimate();
      bht_model_engine engine;
      bht_model_cfg cfg;
      bht_model_track_t track;
      bit [31:0] words[16];
      longint estimate[7];
      longint want[7] = '{166, 100, 19, -74, -181, -301, -421};
      for (int i = 0; i < 16; i++) words[i] = bht_model::stage_reset(i);
      cfg = new(words);
      cfg.min_layers = 2;
      engine = new(1'b1, 1'b0);
      engine.peaks = '{32 * 20 + 16};
      for (int l = 0; l < 7; l++) engine.kept_n[0][l] = 0;

      // layers 1 and 5 single, layers 0, 3 and 6 with two stubs each
      engine.kept_n[0][1] = 1;
      engine.kept_y[0][1][0] = 100;
      engine.kept_id[0][1][0] = 9'd1;
      engine.kept_n[0][5] = 1;
      engine.kept_y[0][5][0] = -300;
      engine.kept_id[0][5][0] = 9'd5;
      engine.kept_n[0][0] = 2;
      engine.kept_y[0][0][0] = 100;
      engine.kept_y[0][0][1] = 230;
      engine.kept_id[0][0][0] = 9'd10;
      engine.kept_id[0][0][1] = 9'd11;
      engine.kept_n[0][3] = 2;
      engine.kept_y[0][3][0] = 0;
      engine.kept_y[0][3][1] = -120;
      engine.kept_id[0][3][0] = 9'd30;
      engine.kept_id[0][3][1] = 9'd31;
      engine.kept_n[0][6] = 2;
      engine.kept_y[0][6][0] = -421;
      engine.kept_y[0][6][1] = -421;
      engine.kept_id[0][6][0] = 9'd60;
      engine.kept_id[0][6][1] = 9'd61;
      for (int l = 0; l < 7; l++) engine.kept_z[0][l] = '{0, 0};
      engine.first_estimate(0, estimate);
      foreach (want[l]) expect_equal(estimate[l], want[l], $sformatf("estimate of layer %0d", l));
      track = '{default: 0};
      expect_equal(engine.fit_track(cfg, 0, 0, track), 1, "fit through the single layers");
      expect_equal(track.mask, 7'h6B, "all stubbed layers kept");
      expect_equal(track.stub_id[0], 9'd11, "layer below the line, nearer stub");
      expect_equal(track.stub_id[3], 9'd31, "inside the line, nearer stub");
      expect_equal(track.stub_id[6], 9'd60, "tie keeps the first");

      // the residual cut measures from each layer's own estimate
      cfg.residual_cut = 73;
      engine.kept_y[0][3][1] = 0;
      expect_equal(engine.fit_track(cfg, 0, 0, track), 1, "cut on layer 3");
      expect_equal(track.mask, 7'h63, "layer 3 dropped at 74");
      cfg.residual_cut = 74;
      expect_equal(engine.fit_track(cfg, 0, 0, track), 1, "cut on layer 3 at the limit");
      expect_equal(track.mask, 7'h6B, "layer 3 kept at 74");

      // one single-stub layer sets a flat estimate, none sets 0
      engine.kept_n[0][5] = 2;
      engine.kept_y[0][5][1] = -300;
      engine.first_estimate(0, estimate);
      foreach (estimate[l]) expect_equal(estimate[l], 100, "flat estimate");
      engine.kept_n[0][1] = 2;
      engine.kept_y[0][1][1] = 100;
      engine.first_estimate(0, estimate);
      foreach (estimate[l]) expect_equal(estimate[l], 0, "no single layer");
    endfunction

    // one candidate with a single stub at the given residual in every layer but those at NoStub
    function void load_singles(bht_model_engine engine, int y[7]);
      for (int l = 0; l < 7; l++) begin
        engine.kept_n[0][l] = y[l] == NoStub ? 0 : 1;
        engine.kept_y[0][l][0] = y[l];
        engine.kept_z[0][l] = '{0, 0};
        engine.kept_id[0][l][0] = 9'(l);
      end
    endfunction

    function void expect_line(bht_model_engine engine, int inner, int outer, int residual_cut,
                              string what);
      longint estimate[7];
      longint want[7];
      engine.line_estimate(0, inner, outer, want);
      engine.first_estimate(0, estimate, residual_cut);
      foreach (want[l]) expect_equal(estimate[l], want[l], $sformatf("%s, layer %0d", what, l));
    endfunction

    // line choice by the sum of clipped distances, worked by hand
    function void test_line_choice();
      bht_model_engine engine;
      bht_model_cfg cfg;
      bht_model_track_t track;
      bit [31:0] words[16];
      longint estimate[7];
      longint line_a[7] = '{1200, 1063, 899, 708, 490, 245, -1};
      for (int i = 0; i < 16; i++) words[i] = bht_model::stage_reset(i);
      cfg = new(words);
      cfg.min_layers = 4;
      cfg.residual_cut = 1024;
      cfg.chi2_cut = 2047;
      engine = new(1'b1, 1'b0);
      engine.peaks = '{32 * 20 + 16};

      // track without its layer-0 stub, a lone noise stub there at 1200
      load_singles(engine, '{1200, 0, 0, 0, 0, 0, 0});
      engine.line_estimate(0, 0, 6, estimate);
      foreach (line_a[l]) expect_equal(estimate[l], line_a[l], $sformatf("line A, layer %0d", l));
      expect_equal(engine.line_cost(0, estimate, 1024), 3368, "cost of line A");
      engine.line_estimate(0, 1, 6, estimate);
      expect_equal(engine.line_cost(0, estimate, 1024), 1025, "cost of line B");
      engine.line_estimate(0, 0, 5, estimate);
      expect_equal(engine.line_cost(0, estimate, 1024), 3047, "cost of line C");
      expect_line(engine, 1, 6, 1024, "noise in layer 0 gives line B");
      track = '{default: 0};
      expect_equal(engine.fit_track(cfg, 0, 0, track), 1, "true line fitted");
      expect_equal(track.mask, 7'h7E, "noise layer dropped");
      expect_equal(track.quality, 6, "quality of the true line");
      cfg.chi2_cut = 0;
      expect_equal(engine.fit_track(cfg, 0, 0, track), 1, "chi2 of the true line is 0");
      expect_equal(track.quality, 6, "quality at chi2_cut 0");

      // a nearer second stub sets the distance of its layer
      engine.kept_n[0][1] = 2;
      engine.kept_y[0][1][1] = 1200;
      engine.line_estimate(0, 0, 6, estimate);
      expect_equal(engine.line_cost(0, estimate, 1024), 137 + 899 + 708 + 490 + 245 + 1,
                   "cost of line A with the nearer stub of layer 1");
      expect_line(engine, 2, 6, 1024, "layer 1 doubled, line B through layer 2");

      // equal costs of A and B go to A
      load_singles(engine, '{NoStub, -640, NoStub, 512, NoStub, -576, NoStub});
      expect_line(engine, 1, 5, 1024, "tie of A and B");

      // equal costs of B and C go to B
      load_singles(engine, '{-768, 640, NoStub, NoStub, -640, NoStub, NoStub});
      expect_line(engine, 1, 4, 1024, "tie of B and C");

      // C alone cheapest
      load_singles(engine, '{NoStub, 640, NoStub, -512, NoStub, 576, NoStub});
      expect_line(engine, 1, 3, 1024, "line C");

      // the clip follows the residual cut: the costs are 3321, 3536 and 3571 at a cut of 1024,
      // and 7177, 5880 and 7829 at 4095
      load_singles(engine, '{1664, -1344, NoStub, -1536, 448, 1600, 1088});
      expect_line(engine, 0, 6, 1024, "line A at a cut of 1024");
      expect_line(engine, 1, 6, 4095, "line B at a cut of 4095");

      // even the largest cut can drop a layer that the cheapest line reaches by extrapolation:
      // the costs are 4822, 4728 and 4823, and layer 0 lies 4192 from line B
      load_singles(engine, '{1216, NoStub, NoStub, -1533, -1523, NoStub, 551});
      expect_line(engine, 3, 6, 4095, "line B over four layers");
      cfg.residual_cut = 4095;
      cfg.chi2_cut = 4095;
      cfg.min_layers = 2;
      expect_equal(engine.fit_track(cfg, 0, 0, track), 1, "fit at the largest cut");
      expect_equal(track.mask, 7'h58, "layer 0 dropped at the largest cut");
    endfunction

    // table entry and stub word builders
    static function bit [63:0] geom_entry(bit enable, int layer, int radius, int phi_origin,
                                          int phi_pitch, int z_origin, int z_pitch, int scale);
      return {
        enable,
        3'(layer),
        12'(radius),
        14'(phi_origin),
        8'(phi_pitch),
        14'(z_origin),
        6'(z_pitch),
        6'(scale)
      };
    endfunction

    static function bit [63:0] stub_word(int module_id, int strip, int column, int bend);
      return {1'b1, 7'(module_id), 10'(strip), 5'(column), 5'(bend), 36'b0};
    endfunction

    // cycle driver
    function void step();
      bht_out_frame frame;
      model.end_cycle(cycle);
      while (model.pop_frame(frame)) seen.push_back(frame);
      cycle++;
    endfunction

    function void start(bit estimator, bit vertex);
      model = new(estimator, vertex);
      seen.delete();
      cycle = 0;
      model.reset_assert(cycle);
      step();
      model.reset_release(cycle);
      step();
    endfunction

    function void write(bit [15:0] addr, bit [31:0] data);
      bit [31:0] rdata;
      bit slverr;
      bit exact;
      model.apb_access(cycle, 1'b1, addr, data, 4'hF, rdata, slverr, exact);
      expect_equal(slverr, 0, "write accepted");
      step();
      step();
    endfunction

    function bit [31:0] read(bit [15:0] addr, output bit slverr, output bit exact);
      bit [31:0] rdata;
      model.apb_access(cycle, 1'b0, addr, 32'h0, 4'h0, rdata, slverr, exact);
      step();
      step();
      return rdata;
    endfunction

    // lock with one out-of-phase link
    function void test_lock();
      longint base;
      start(1'b0, 1'b0);
      while (cycle < 100) step();
      base = cycle;
      while (cycle < base + 60) begin
        if (cycle == base + 30) model.link_word(0, cycle, 1'b1, header(0, 1));
        if (cycle == base + 36)
          for (int l = 1; l <= 8; l++) model.link_word(l, cycle, 1'b1, header(l, 1));
        if (cycle == base + 40)
          for (int l = 9; l < 18; l++) model.link_word(l, cycle, 1'b1, header(l, 1));
        if (cycle == base + 36 + 2 * Skew)
          expect_equal(model.locked, 0, "no lock before the decision");
        step();
        if (cycle == base + 36 + 2 * Skew + 1) begin
          expect_equal(model.locked, 1, "lock decided");
          expect_equal(model.next_t0, base + 72, "first period start");
        end
      end
      expect_equal(model.count_low[111], 1, "lock counted");
    endfunction

    // a cluster that starts before t_ready is never locked to its tail
    function void test_lock_after_reset();
      longint ready;
      start(1'b0, 1'b0);
      ready = model.t_ready;
      while (cycle < ready - 1) step();
      for (int l = 0; l < 5; l++) model.link_word(l, cycle, 1'b1, header(l, 1));
      step();
      step();
      for (int l = 5; l < 18; l++) model.link_word(l, cycle, 1'b1, header(l, 1));
      while (cycle < ready + 40) step();
      expect_equal(model.locked, 0, "no lock to the tail of a cluster");
      for (int l = 0; l < 18; l++) model.link_word(l, cycle, 1'b1, header(l, 2));
      while (cycle < ready + 60) step();
      expect_equal(model.locked, 1, "lock to the next cluster");
    endfunction

    static function bit [63:0] header(int link, int event_id);
      return {4'hA, 7'b0, 5'(link), 32'b0, 16'(event_id)};
    endfunction

    // one frame on every link, with stub words per link and slot
    function void send_event(int event_id, bit [63:0] stubs[18][16]);
      bit [31:0] crc[18];
      for (int word = 0; word < 18; word++) begin
        for (int l = 0; l < 18; l++) begin
          if (word == 0) begin
            model.link_word(l, cycle, 1'b1, header(l, event_id));
            crc[l] = bht_model_crc::add_word(32'hFFFF_FFFF, header(l, event_id));
          end else if (word < 17) begin
            model.link_word(l, cycle, 1'b0, stubs[l][word-1]);
            crc[l] = bht_model_crc::add_word(crc[l], stubs[l][word-1]);
          end else begin
            model.link_word(l, cycle, 1'b1, {4'hC, 28'b0, crc[l]});
          end
        end
        step();
        step();
      end
    endfunction

    // the 73rd copy of a sector is truncated in intake order
    function void test_truncation();
      bit [63:0] none[18][16];
      bit [63:0] stubs[18][16];
      int radius[7] = '{400, 600, 840, 1120, 1440, 1800, 2160};
      longint t0;
      bit [63:0] want;
      bit [63:0] header_word;

      start(1'b0, 1'b0);
      for (int pair = 0; pair < 9; pair++) begin
        for (int member = 0; member < 2; member++) begin
          for (int module_id = 0; module_id < 6; module_id++) begin
            write(16'h4000 + 16'(pair * 'h800 + 8 * (128 * member + module_id)), geom_entry(
                  1, module_id, radius[module_id], 4096, 0, -radius[module_id] / 4, 0, 0
                  ) & 64'hFFFF_FFFF);
            write(16'h4004 + 16'(pair * 'h800 + 8 * (128 * member + module_id)), geom_entry(
                  1, module_id, radius[module_id], 4096, 0, -radius[module_id] / 4, 0, 0) >> 32);
          end
        end
      end
      foreach (none[l, k]) none[l][k] = '0;
      stubs = none;
      for (int l = 0; l < 18; l++) begin
        for (int k = 0; k < 4; k++) stubs[l][k] = stub_word(l % 5, 0, 0, 0);
      end
      stubs[0][4] = stub_word(5, 0, 0, 0);

      while (cycle % 36 != 0) step();
      send_event(0, none);
      t0 = cycle;
      send_event(1, stubs);
      while (cycle < t0 + model.latency()) step();

      expect_equal(model.locked, 1, "locked");
      seen = seen.find(f) with (f.t0 == t0);
      expect_equal(seen.size(), 4, "frames of one event");
      expect_equal(seen[0].t0, t0, "period start");
      expect_equal(seen[0].start_cycle, t0 + model.latency() - 33, "frame start");
      header_word = {4'hA, 16'd1, 1'b0, 8'd0, 8'h00, 8'h04, 1'b0, 18'h0};
      foreach (seen[i]) expect_equal(seen[i].data[0], header_word, "output header");
      want = {1'b1, 9'(8), 14'(3968), 12'(-128), 11'(0), 7'h1F, 3'(5), 1'b0, 3'(2), 3'(7)};
      expect_equal(seen[0].data[1], want, "track word");
      expect_equal(seen[1].data[1], 0, "empty slot");
      expect_equal(seen[0].data[33][47:32], {8'd1, 2'b0, 6'd1}, "trailer counts link 0");
      expect_equal(seen[1].data[33][47:32], {8'd1, 2'b0, 6'd0}, "trailer counts link 1");
      while (cycle < t0 + model.latency() + 2) step();
      expect_equal(model.counter(16'h0808), 1, "truncation counter");
      expect_equal(model.counter(16'h084C), 1, "event counter");
      expect_equal(model.counter(16'h0400), 0, "no link errors");
    endfunction

    // scheduled link words
    typedef struct {
      longint cycle;
      int link;
      bit ctrl;
      bit [63:0] data;
    } word_item_t;
    word_item_t items[$];

    function void add_word(int link, longint at, bit ctrl, bit [63:0] data);
      items.push_back('{cycle: at, link: link, ctrl: ctrl, data: data});
    endfunction

    // one frame of null stubs, with an optional gap before word gap_k and a control word at ctrl_k
    function void add_frame(int link, longint first, int event_id, int link_id = -1, int gap_k = 0,
                            int gap = 0, int ctrl_k = 0, bit bad_crc = 0);
      bit [63:0] word;
      bit [31:0] crc;
      longint at;
      word = header(link_id < 0 ? link : link_id, event_id);
      crc  = bht_model_crc::add_word(32'hFFFF_FFFF, word);
      add_word(link, first, 1'b1, word);
      for (int k = 1; k <= 17; k++) begin
        at = first + 2 * k + (gap_k > 0 && k >= gap_k ? gap : 0);
        if (k == 17) add_word(link, at, 1'b1, {4'hC, 28'b0, bad_crc ? ~crc : crc});
        else begin
          word = k == ctrl_k ? 64'hC000_0000_0000_0000 : 64'h0;
          crc  = bht_model_crc::add_word(crc, word);
          add_word(link, at, k == ctrl_k, word);
        end
      end
    endfunction

    function void run_until(longint last);
      while (cycle <= last) begin
        foreach (items[i]) begin
          if (items[i].cycle == cycle)
            model.link_word(items[i].link, cycle, items[i].ctrl, items[i].data);
        end
        step();
      end
      items = items.find(item) with (item.cycle >= cycle);
    endfunction

    // link status of every kind in one event
    function void test_link_status();
      longint lock_at;
      longint t0;
      bit [17:0] errors;
      bht_out_frame frames[$];
      start(1'b1, 1'b1);
      write(16'h0100, 32'h0003_FDFF);
      write(16'h0008, 32'h1);
      while (cycle % 36 != 0) step();
      lock_at = cycle;
      for (int l = 0; l < 18; l++) add_frame(l, lock_at, 0);
      run_until(lock_at + 35);
      t0 = lock_at + 36;
      add_frame(0, t0, 1);
      add_frame(1, t0, 1, .bad_crc(1));
      add_frame(2, t0, 1, .gap_k(5), .gap(10));
      add_frame(3, t0, 1, .ctrl_k(3));
      add_frame(5, t0, 1, .link_id(6));
      add_frame(6, t0, 7);
      add_frame(7, t0 + Skew, 1);
      add_frame(8, t0 + Skew + 1, 1);
      add_frame(9, t0, 1);
      add_word(10, t0, 1'b1, header(10, 1));
      add_frame(10, t0 + 2, 1);
      add_frame(11, t0, 1, .gap_k(5), .gap(3));
      add_word(11, t0 + 9, 1'b1, header(11, 1));
      for (int l = 12; l < 18; l++) add_frame(l, t0 + 1, 1);
      run_until(t0 + 35);
      for (int l = 0; l < 18; l++) if (!(l inside {2, 7, 8, 11})) add_frame(l, t0 + 36, 5);
      run_until(t0 + 36 + model.latency());

      expect_equal(model.locked, 1, "locked");
      frames = seen.find(f) with (f.t0 == t0 && f.link == 0);
      expect_equal(frames.size(), 1, "frame of the status event");
      errors = 18'b00_0000_0101_0111_1110;
      expect_equal(frames[0].data[0], {4'hA, 16'd1, 1'b0, 8'd0, 8'h00, 8'h00, 1'b0, errors},
                   "status header");
      frames = seen.find(f) with (f.t0 == t0 + 36 && f.link == 0);
      expect_equal(frames[0].data[0][59:44], 5, "resynchronized event id");
      expect_equal(frames[0].data[0][18], 1, "resynchronized flag");
      expect_equal(model.counter(16'h0400 + 32 * 1 + 4 * 4), 1, "crc error counted");
      expect_equal(model.counter(16'h0400 + 32 * 2 + 4 * 2), 1, "timeout counted");
      expect_equal(model.counter(16'h0400 + 32 * 3 + 4 * 3), 1, "framing counted");
      expect_equal(model.counter(16'h0400 + 32 * 4 + 4 * 0), 1, "missing counted");
      expect_equal(model.counter(16'h0400 + 32 * 5 + 4 * 1), 1, "link id misaligned");
      expect_equal(model.counter(16'h0400 + 32 * 6 + 4 * 1), 1, "event id misaligned");
      expect_equal(model.counter(16'h0400 + 32 * 8 + 4 * 0), 2, "late header missing");
      expect_equal(model.counter(16'h0400 + 32 * 9 + 4 * 0), 0, "disabled link not counted");
      expect_equal(model.counter(16'h0400 + 32 * 10 + 4 * 3), 1, "second header dropped");
      expect_equal(model.counter(16'h0400 + 32 * 11 + 4 * 3), 0, "back-to-back word ignored");
      expect_equal(model.counter(16'h0850), 1, "resynchronization counted");
    endfunction

    function void access (bit [15:0] addr, bit [31:0] data);
      bit [31:0] rdata;
      bit slverr;
      bit exact;
      model.apb_access(cycle, 1'b1, addr, data, 4'hF, rdata, slverr, exact);
      expect_equal(slverr, 0, "access accepted");
    endfunction

    // commit and table write timing against the period start
    function void test_config_timing();
      longint t0;
      bit [63:0] entry;
      bit [63:0] stubs[18][16];
      bht_out_frame frames[$];
      start(1'b0, 1'b0);
      while (cycle % 36 != 0) step();
      for (int l = 0; l < 18; l++) add_frame(l, cycle, 0);
      t0 = cycle + 36;
      for (int n = 1; n <= 3; n++) begin
        for (int l = 0; l < 17; l++) add_frame(l, t0 + 36 * (n - 1), n);
      end
      foreach (items[i]) begin
        if (items[i].link == 0 && items[i].cycle == t0 + 2) items[i].data = stub_word(9, 0, 0, 0);
        if (items[i].link == 0 && items[i].cycle == t0 + 38) items[i].data = stub_word(10, 0, 0, 0);
      end
      entry = geom_entry(1, 0, 400, 0, 0, 0, 0, 0);
      run_until(t0 + 10);
      access (16'h4000 + 8 * 9, entry[31:0]);
      run_until(t0 + 15);
      access (16'h4004 + 8 * 9, entry[63:32]);
      run_until(t0 + 36 + 12);
      access (16'h4000 + 8 * 10, entry[31:0]);
      run_until(t0 + 36 + 16);
      access (16'h4004 + 8 * 10, entry[63:32]);
      run_until(t0 + 60);
      access (16'h0100, 32'h0001_FFFF);
      run_until(t0 + 70);
      access (16'h0008, 32'h1);
      run_until(t0 + 72 + model.latency());
      expect_equal(model.counter(16'h0840), 1, "table write timing");
      frames = seen.find(f) with (f.t0 == t0 + 36 && f.link == 0);
      expect_equal(frames[0].data[0][17], 1, "link 17 missing before the commit");
      frames = seen.find(f) with (f.t0 == t0 + 72 && f.link == 0);
      expect_equal(frames[0].data[0][17], 0, "link 17 disabled from the commit");
      expect_equal(model.active[0], 32'h0001_FFFF, "active set");
    endfunction

    // re-lock and reset cut the frames on the links
    function void test_cuts();
      longint base;
      longint relock_at;
      bht_out_frame frames[$];
      start(1'b1, 1'b0);
      while (cycle % 36 != 0) step();
      base = cycle;
      for (int n = 0; n < 16; n++) for (int l = 0; l < 18; l++) add_frame(l, base + 36 * n, n);
      relock_at = base + 36 + model.latency() - 33 + 10;
      run_until(relock_at - 1);
      access (16'h0008, 32'h2);
      run_until(relock_at + 3);
      expect_equal(model.locked, 0, "unlocked after the re-lock");
      frames = seen.find(f) with (f.t0 == base + 36);
      expect_equal(frames.size(), 4, "frames of the cut event");
      foreach (frames[i]) expect_equal(frames[i].words, 13, "frame cut by the re-lock");
      frames = seen.find(f) with (f.t0 > base + 36 && f.words > 0);
      expect_equal(frames.size(), 0, "later frames dropped");
      run_until(base + 36 * 13);
      expect_equal(model.locked, 1, "locked again");
      expect_equal(model.count_low[111], 2, "two locks");
      frames = seen.find(f) with (f.t0 > base + 36 && f.words > 0);
      expect_equal(frames.size() > 0, 1, "frames after the new lock");
      expect_equal(frames[0].t0 % 36, base % 36, "new lock in phase");
      expect_equal(frames[0].words, 34, "whole frame");
      while (cycle < frames[0].start_cycle + 5) step();
      model.reset_assert(cycle);
      expect_equal(frames[0].words, 5, "frame cut by reset");
      expect_equal(model.counter(16'h0854), 0, "counters cleared by reset");
      items.delete();
    endfunction

    function void test_registers();
      bit slverr;
      bit exact;
      bit [31:0] value;
      start(1'b1, 1'b1);
      expect_equal(read(16'h0000, slverr, exact), 32'h4248_5401, "ID");
      expect_equal(read(16'h0004, slverr, exact), {16'(LatencyEstimator), 8'd8, 8'd3}, "BUILD");
      expect_equal(read(16'h0104, slverr, exact), 32'h4520_1B58, "staging reset");
      expect_equal(read(16'h0110, slverr, exact), 32'h0000_0E00, "eta boundary reset");
      expect_equal(read(16'h0120, slverr, exact), 32'h1D1E_1F20, "weights reset");
      value = read(16'h0414, slverr, exact);
      expect_equal(slverr, 1, "unmapped counter slot");
      model.apb_access(cycle, 1'b1, 16'h0000, 32'h1, 4'hF, value, slverr, exact);
      expect_equal(slverr, 1, "write to ID");
      model.apb_access(cycle, 1'b1, 16'h0100, 32'h1, 4'h7, value, slverr, exact);
      expect_equal(slverr, 1, "partial strobe");
      write(16'h0100, 32'hFFFF_FFFF);
      expect_equal(read(16'h0100, slverr, exact), 32'h0003_FFFF, "reserved bits");
      expect_equal(read(16'h0200, slverr, exact), 32'h0003_FFFF, "active before commit");
      write(16'h0100, 32'h0000_0001);
      write(16'h0008, 32'h1);
      expect_equal(read(16'h0200, slverr, exact), 32'h0000_0001, "commit while unlocked");
      write(16'h4000, 32'h1234_5678);
      write(16'h4804, 32'h9ABC_DEF0);
      expect_equal(read(16'h4800, slverr, exact), 32'h1234_5678, "table low word");
      expect_equal(read(16'h4804, slverr, exact), 32'h9ABC_DEF0, "table high word");
      expect_equal(model.lut_event.entry[1][0], 64'h9ABC_DEF0_1234_5678, "table entry");
      value = read(16'h8800, slverr, exact);
      expect_equal(slverr, 1, "past the tables");
    endfunction

    // two reset cycles under a held high-word write of entry 0 of pair 1, then its completion
    function bit held_over_reset(bit [31:0] high);
      bit slverr;
      bit exact;
      bit [31:0] value;
      model.reset_assert(cycle);
      step();
      step();
      model.reset_release(cycle);
      step();
      step();
      model.apb_access(cycle, 1'b1, 16'h4804, high, 4'hF, value, slverr, exact);
      return slverr;
    endfunction

    // high-word writes held over a reset that falls after their table cycle or before it
    function void test_held_write_reset();
      start(1'b1, 1'b1);
      write(16'h4000, 32'h1111_2222);
      write(16'h4804, 32'h3333_4444);

      write(16'h4000, 32'h5555_6666);
      model.apb_begin(cycle, 1'b1, 16'h4804, 32'h7777_8888, 4'hF);
      step();
      step();
      expect_equal(model.table_state.apb_cycle, cycle - 1, "table cycle before the reset");
      expect_equal(held_over_reset(32'h7777_8888), 1, "held write refused after the reset");
      expect_equal(model.table_state.stored[1][0][63:0], 64'h7777_8888_5555_6666,
                   "stored entry of a write past its table cycle");
      expect_equal(model.lut_event.entry[1][0], 64'h7777_8888_5555_6666,
                   "lookup entry of a write past its table cycle");
      step();

      write(16'h4000, 32'h9999_AAAA);
      model.apb_begin(cycle, 1'b1, 16'h4804, 32'hBBBB_CCCC, 4'hF);
      expect_equal(held_over_reset(32'hBBBB_CCCC), 1,
                   "held write refused after a reset in its first access cycle");
      expect_equal(model.lut_event.entry[1][0], 64'h7777_8888_5555_6666,
                   "lookup entry of a write without a table cycle");
    endfunction

    // fitted track of a sector with one stub identity per layer, 0 where the mask is clear
    static function bht_model_track_t dup_track(int sector, int cand, int phi0, int tanl, int mask,
                                                int ids[7]);
      bht_model_track_t track;
      track = '{default: 0};
      track.sector = sector;
      track.cand = cand;
      track.phi0 = phi0;
      track.tanl = tanl;
      track.mask = mask;
      track.quality = 5;
      for (int l = 0; l < 7; l++) track.stub_id[l] = 9'(ids[l]);
      return track;
    endfunction

    function void expect_fates(bht_model_engine engine, bht_model_cfg cfg,
                               bht_model_fate_e fates[$], string what);
      int kept;
      int removals;
      int drops;
      kept = 0;
      removals = 0;
      drops = 0;
      engine.remove_duplicates(cfg);
      expect_equal(engine.fate.size(), fates.size(), {what, ": tracks"});
      foreach (fates[i]) begin
        expect_equal(engine.fate[i], fates[i], $sformatf("%s: fate of track %0d", what, i));
        if (fates[i] == BhtModelKept) kept++;
        if (fates[i] == BhtModelDuplicateRemoval) removals++;
        if (fates[i] == BhtModelOwnershipDrop) drops++;
      end
      expect_equal(engine.kept.size(), kept, {what, ": kept"});
      expect_equal(engine.duplicate_removals, removals, {what, ": duplicate removals"});
      expect_equal(engine.ownership_drops, drops, {what, ": ownership drops"});
    endfunction

    // one fitted track alone against its guard band
    function void expect_guard(bht_model_engine engine, bht_model_cfg cfg, int sector, int phi0,
                               int tanl, bit expect_kept, string what);
      int ids[7] = '{1, 2, 3, 4, 5, 6, 7};
      engine.fitted.delete();
      engine.fitted.push_back(dup_track(sector, 0, phi0, tanl, 7'h7F, ids));
      expect_fates(engine, cfg, '{expect_kept ? BhtModelKept : BhtModelOwnershipDrop}, what);
    endfunction

    // two owned tracks of one sector with the given masks, sharing the stubs of the layers in
    // shared and holding other stubs elsewhere
    function void expect_shared(bht_model_engine engine, bht_model_cfg cfg, int mask_a, int mask_b,
                                int shared, bit duplicate, string what);
      int ids_a[7] = '{10, 11, 12, 13, 14, 15, 16};
      int ids_b[7];
      foreach (ids_b[l]) ids_b[l] = shared[l] ? ids_a[l] : 100 + l;
      engine.fitted = '{dup_track(2, 3, 5000, -100, mask_a, ids_a),
                        dup_track(2, 7, 5000, -100, mask_b, ids_b)};
      expect_fates(engine, cfg, duplicate ? '{BhtModelKept, BhtModelDuplicateRemoval} :
                   '{BhtModelKept, BhtModelKept}, what);
    endfunction

    // duplicate rule on hand-made tracks, default boundaries and margins
    function void test_duplicate_rule();
      bht_model_engine engine;
      bht_model_cfg cfg;
      bit [31:0] words[16];
      int ids_a[7] = '{16, 33, 50, 67, 84, 101, 118};
      int ids_b[7];
      int ids_c[7];
      int ids_four[7] = '{16, 33, 201, 67, 84, 203, 204};
      for (int i = 0; i < 16; i++) words[i] = bht_model::stage_reset(i);
      cfg = new(words);
      engine = new(1'b0, 1'b0);

      // two sectors sharing layers 0, 1, 3 and 4, the owned one wins
      engine.fitted = '{dup_track(2, 0, 8100, -100, 7'h7F, ids_a),
                        dup_track(3, 0, 8100, -100, 7'h7F, ids_four)};
      expect_fates(engine, cfg, '{BhtModelKept, BhtModelDuplicateRemoval}, "four shared, owner first");
      engine.fitted = '{dup_track(2, 4, 8200, -100, 7'h7F, ids_a),
                        dup_track(3, 9, 8200, -100, 7'h7F, ids_four)};
      expect_fates(engine, cfg, '{BhtModelDuplicateRemoval, BhtModelKept}, "four shared, owner second");

      // one shared stub, or a match in a layer outside one mask, is no duplicate
      ids_b = '{16, 200, 201, 68, 202, 203, 204};
      engine.fitted = '{dup_track(2, 0, 8100, -100, 7'h7F, ids_a),
                        dup_track(3, 0, 8100, -100, 7'h7F, ids_b)};
      expect_fates(engine, cfg, '{BhtModelKept, BhtModelKept}, "one shared");
      ids_b = '{16, 200, 201, 67, 202, 203, 204};
      engine.fitted = '{dup_track(2, 0, 8100, -100, 7'h7F, ids_a),
                        dup_track(3, 0, 8100, -100, 7'h77, ids_b)};
      expect_fates(engine, cfg, '{BhtModelKept, BhtModelKept}, "match outside the mask");
      engine.fitted = '{dup_track(2, 0, 8100, -100, 7'h7F, ids_a),
                        dup_track(3, 0, 7679, -100, 7'h77, ids_b)};
      expect_fates(engine, cfg, '{BhtModelKept, BhtModelOwnershipDrop}, "one shared, outside");

      // shared stubs against half the layers of the shorter track, and never fewer than two
      expect_shared(engine, cfg, 7'h7F, 7'h7F, 7'h07, 0, "three of seven");
      expect_shared(engine, cfg, 7'h7F, 7'h7F, 7'h0F, 1, "four of seven");
      expect_shared(engine, cfg, 7'h7F, 7'h1F, 7'h03, 0, "two of five");
      expect_shared(engine, cfg, 7'h7F, 7'h1F, 7'h07, 1, "three of five");
      expect_shared(engine, cfg, 7'h3F, 7'h7E, 7'h06, 0, "two of six");
      expect_shared(engine, cfg, 7'h3F, 7'h7E, 7'h0E, 1, "three of six");
      expect_shared(engine, cfg, 7'h7F, 7'h0F, 7'h03, 1, "two of four");
      expect_shared(engine, cfg, 7'h7F, 7'h0F, 7'h01, 0, "one of four");
      expect_shared(engine, cfg, 7'h07, 7'h07, 7'h01, 0, "one of three");
      expect_shared(engine, cfg, 7'h07, 7'h07, 7'h03, 1, "two of three");
      expect_shared(engine, cfg, 7'h03, 7'h03, 7'h01, 0, "one of two");
      expect_shared(engine, cfg, 7'h03, 7'h03, 7'h03, 1, "two of two");

      // three sectors at a corner, only sector 4 owns the track
      engine.fitted = '{dup_track(2, 0, 8150, 10, 7'h7F, ids_a),
                        dup_track(3, 0, 8150, 10, 7'h7F, ids_a),
                        dup_track(4, 0, 8150, 10, 7'h7F, ids_a)};
      expect_fates(engine, cfg,
                   '{BhtModelDuplicateRemoval, BhtModelDuplicateRemoval, BhtModelKept},
                   "three sectors");

      // four sectors at a corner, on the boundaries exactly, sector 5 owns it
      engine.fitted = '{dup_track(2, 0, 8192, 0, 7'h7F, ids_a),
                        dup_track(3, 0, 8192, 0, 7'h7F, ids_a),
                        dup_track(4, 0, 8192, 0, 7'h7F, ids_a),
                        dup_track(5, 0, 8192, 0, 7'h7F, ids_a)};
      expect_fates(engine, cfg, '{BhtModelDuplicateRemoval, BhtModelDuplicateRemoval,
                                  BhtModelDuplicateRemoval, BhtModelKept}, "four sectors, owner");

      // four sectors that all disown their fits, the lowest sector is kept
      engine.fitted = '{dup_track(2, 0, 8200, 10, 7'h7F, ids_a),
                        dup_track(3, 0, 8100, 10, 7'h7F, ids_a),
                        dup_track(4, 0, 8200, -10, 7'h7F, ids_a),
                        dup_track(5, 0, 8100, -10, 7'h7F, ids_a)};
      expect_fates(engine, cfg, '{BhtModelKept, BhtModelDuplicateRemoval,
                                  BhtModelDuplicateRemoval, BhtModelDuplicateRemoval},
                   "four sectors, none owned");

      // a duplicate outside its guard band is removed, not counted as an ownership drop
      engine.fitted = '{dup_track(0, 0, 8000, -600, 7'h7F, ids_a),
                        dup_track(1, 0, 5000, -600, 7'h7F, ids_a)};
      expect_fates(engine, cfg, '{BhtModelKept, BhtModelDuplicateRemoval}, "removal outside");
      engine.fitted = '{dup_track(0, 0, 9000, -600, 7'h7F, ids_a),
                        dup_track(1, 0, 5000, -600, 7'h7F, ids_a)};
      expect_fates(engine, cfg, '{BhtModelKept, BhtModelDuplicateRemoval},
                   "kept outside its guard band");

      // chain: 2 beats 4 beats 6, sectors 2 and 6 are two eta sectors apart
      ids_b = '{16, 33, 300, 301, 302, 101, 118};
      ids_c = '{16, 33, 300, 301, 302, 101, 118};
      engine.fitted = '{dup_track(2, 0, 5000, -10, 7'h7F, ids_a),
                        dup_track(4, 0, 5000, -10, 7'h7F, ids_b),
                        dup_track(6, 0, 5000, -10, 7'h7F, ids_c)};
      engine.fitted[1].stub_id[0] = 9'(ids_a[0]);
      engine.fitted[1].stub_id[1] = 9'(ids_a[1]);
      engine.fitted[2].stub_id[0] = 9'(500);
      engine.fitted[2].stub_id[1] = 9'(501);
      expect_fates(engine, cfg,
                   '{BhtModelKept, BhtModelDuplicateRemoval, BhtModelKept}, "chain");
      engine.fitted = '{dup_track(0, 0, 5000, -700, 7'h7F, ids_a),
                        dup_track(4, 0, 5000, 100, 7'h7F, ids_a),
                        dup_track(6, 0, 5000, 600, 7'h7F, ids_a)};
      expect_fates(engine, cfg,
                   '{BhtModelKept, BhtModelKept, BhtModelDuplicateRemoval}, "eta distance two");

      // two peaks of one sector, both owned, the lower candidate wins
      engine.fitted = '{dup_track(2, 3, 5000, -100, 7'h7F, ids_a),
                        dup_track(2, 7, 5000, -100, 7'h7F, ids_a)};
      expect_fates(engine, cfg, '{BhtModelKept, BhtModelDuplicateRemoval}, "one sector");
      engine.fitted = '{dup_track(2, 0, 5000, -100, 7'h7F, ids_a),
                        dup_track(2, 1, 5000, -100, 7'h7F, ids_a),
                        dup_track(2, 2, 5000, -100, 7'h7F, ids_a)};
      expect_fates(engine, cfg,
                   '{BhtModelKept, BhtModelDuplicateRemoval, BhtModelDuplicateRemoval},
                   "one sector, three peaks");

      // two peaks of one sector, only the second fit lies in the sector
      engine.fitted = '{dup_track(2, 3, 5000, 10, 7'h7F, ids_a),
                        dup_track(2, 7, 5000, -100, 7'h7F, ids_four)};
      expect_fates(engine, cfg, '{BhtModelDuplicateRemoval, BhtModelKept}, "one sector, owner");
      engine.fitted = '{dup_track(3, 3, 8100, -100, 7'h7F, ids_a),
                        dup_track(3, 7, 8300, -100, 7'h7F, ids_four)};
      expect_fates(engine, cfg, '{BhtModelDuplicateRemoval, BhtModelKept},
                   "one sector, phi owner");

      // two peaks of one sector with one stub in common stay apart
      ids_b = '{16, 200, 201, 68, 202, 203, 204};
      engine.fitted = '{dup_track(2, 3, 5000, 10, 7'h7F, ids_a),
                        dup_track(2, 7, 5000, -100, 7'h7F, ids_b)};
      expect_fates(engine, cfg, '{BhtModelKept, BhtModelKept}, "one sector, one shared");

      // quality decides between two owned or two unowned tracks, then the address
      engine.fitted = '{dup_track(2, 3, 5000, -100, 7'h7F, ids_a),
                        dup_track(2, 7, 5000, -100, 7'h7F, ids_four)};
      engine.fitted[1].quality = 6;
      expect_fates(engine, cfg, '{BhtModelDuplicateRemoval, BhtModelKept}, "higher quality");
      engine.fitted = '{dup_track(2, 0, 8200, 10, 7'h7F, ids_a),
                        dup_track(3, 0, 8100, 10, 7'h7F, ids_four)};
      engine.fitted[1].quality = 4;
      expect_fates(engine, cfg, '{BhtModelKept, BhtModelDuplicateRemoval}, "unowned, quality");
      engine.fitted[0].quality = 3;
      expect_fates(engine, cfg, '{BhtModelDuplicateRemoval, BhtModelKept},
                   "unowned, quality over address");
      engine.fitted = '{dup_track(2, 0, 8100, -100, 7'h7F, ids_a),
                        dup_track(3, 0, 8100, -100, 7'h7F, ids_four)};
      engine.fitted[1].quality = 7;
      expect_fates(engine, cfg, '{BhtModelDuplicateRemoval, BhtModelKept}, "quality over owned");

      // guard band edges at the boundary plus or minus the margin
      expect_guard(engine, cfg, 0, 8703, -600, 1, "phi guard p0 inside");
      expect_guard(engine, cfg, 0, 8704, -600, 0, "phi guard p0 outside");
      expect_guard(engine, cfg, 1, 7680, -600, 1, "phi guard p1 inside");
      expect_guard(engine, cfg, 1, 7679, -600, 0, "phi guard p1 outside");
      expect_guard(engine, cfg, 0, -300, -600, 1, "outer phi edge p0");
      expect_guard(engine, cfg, 1, 20000, -600, 1, "outer phi edge p1");
      expect_guard(engine, cfg, 0, 5000, -449, 1, "eta 0 upper inside");
      expect_guard(engine, cfg, 0, 5000, -448, 0, "eta 0 upper outside");
      expect_guard(engine, cfg, 0, 5000, -2048, 1, "eta 0 no lower edge");
      expect_guard(engine, cfg, 2, 5000, -576, 1, "eta 1 lower inside");
      expect_guard(engine, cfg, 2, 5000, -577, 0, "eta 1 lower outside");
      expect_guard(engine, cfg, 2, 5000, 63, 1, "eta 1 upper inside");
      expect_guard(engine, cfg, 2, 5000, 64, 0, "eta 1 upper outside");
      expect_guard(engine, cfg, 5, 9000, -64, 1, "eta 2 lower inside");
      expect_guard(engine, cfg, 5, 9000, -65, 0, "eta 2 lower outside");
      expect_guard(engine, cfg, 5, 9000, 575, 1, "eta 2 upper inside");
      expect_guard(engine, cfg, 5, 9000, 576, 0, "eta 2 upper outside");
      expect_guard(engine, cfg, 7, 9000, 448, 1, "eta 3 lower inside");
      expect_guard(engine, cfg, 7, 9000, 447, 0, "eta 3 lower outside");
      expect_guard(engine, cfg, 7, 9000, 2047, 1, "eta 3 no upper edge");

      // ownership edges decide between duplicates
      engine.fitted = '{dup_track(0, 0, 8191, -600, 7'h7F, ids_a),
                        dup_track(1, 0, 8191, -600, 7'h7F, ids_a)};
      expect_fates(engine, cfg, '{BhtModelKept, BhtModelDuplicateRemoval}, "phi0 8191");
      engine.fitted = '{dup_track(0, 0, 8192, -600, 7'h7F, ids_a),
                        dup_track(1, 0, 8192, -600, 7'h7F, ids_a)};
      expect_fates(engine, cfg, '{BhtModelDuplicateRemoval, BhtModelKept}, "phi0 8192");
      engine.fitted = '{dup_track(4, 0, 5000, -1, 7'h7F, ids_a),
                        dup_track(2, 0, 5000, -1, 7'h7F, ids_a)};
      expect_fates(engine, cfg, '{BhtModelDuplicateRemoval, BhtModelKept}, "tanl -1");
      engine.fitted = '{dup_track(2, 0, 5000, 0, 7'h7F, ids_a),
                        dup_track(4, 0, 5000, 0, 7'h7F, ids_a)};
      expect_fates(engine, cfg, '{BhtModelDuplicateRemoval, BhtModelKept}, "tanl 0");
    endfunction

    // stub identities of a fitted track, worked by hand
    function void test_track_ids();
      bht_model_engine engine;
      bht_model_cfg cfg;
      bht_model_track_t track;
      bit [31:0] words[16];
      for (int i = 0; i < 16; i++) words[i] = bht_model::stage_reset(i);
      cfg = new(words);
      cfg.min_layers = 2;
      engine = new(1'b1, 1'b0);
      engine.peaks = '{32 * 20 + 16};
      for (int l = 0; l < 7; l++) engine.kept_n[0][l] = 0;
      engine.kept_n[0][0] = 1;
      engine.kept_y[0][0][0] = 100;
      engine.kept_z[0][0][0] = 200;
      engine.kept_id[0][0][0] = {5'd3, 4'd7};
      engine.kept_n[0][6] = 2;
      engine.kept_y[0][6][0] = 1500;
      engine.kept_z[0][6][0] = -7;
      engine.kept_id[0][6][0] = {5'd17, 4'd0};
      engine.kept_y[0][6][1] = 100;
      engine.kept_z[0][6][1] = 1080;
      engine.kept_id[0][6][1] = {5'd12, 4'd15};
      track = '{default: 0};
      expect_equal(engine.fit_track(cfg, 1, 0, track), 1, "fit with ids");
      expect_equal(track.stub_id[0], {5'd3, 4'd7}, "single stub id");
      expect_equal(track.stub_id[6], {5'd12, 4'd15}, "selected stub id");
      expect_equal(track.stub_id[3], 0, "id outside the mask");

      // without the estimator the first kept stub of the layer
      engine = new(1'b0, 1'b0);
      engine.peaks = '{32 * 20 + 16};
      for (int l = 0; l < 7; l++) engine.kept_n[0][l] = 0;
      engine.kept_n[0][0] = 1;
      engine.kept_z[0][0][0] = 200;
      engine.kept_id[0][0][0] = {5'd3, 4'd7};
      engine.kept_n[0][6] = 2;
      engine.kept_z[0][6][0] = -7;
      engine.kept_id[0][6][0] = {5'd17, 4'd0};
      engine.kept_z[0][6][1] = 1080;
      engine.kept_id[0][6][1] = {5'd12, 4'd15};
      track = '{default: 0};
      expect_equal(engine.line_track(cfg, 1, 0, track), 1, "line with ids");
      expect_equal(track.stub_id[6], {5'd17, 4'd0}, "first stub id");
    endfunction

    // one track seen by sectors 2 and 3, through the whole model
    function void test_duplicate_event();
      bit [63:0] none[18][16];
      bit [63:0] stubs[18][16];
      longint t0;
      bit [63:0] want;
      bit [63:0] entry;
      bit [15:0] addr;
      start(1'b0, 1'b0);
      write(16'h010C, {2'b0, 14'd12088, 2'b0, 14'd4096});
      write(16'h0008, 32'h1);
      for (int layer = 0; layer < 5; layer++) begin
        entry = geom_entry(1, layer, 400, 8150, 0, -100, 0, 0);
        addr = 16'h4000 + 16'(layer / 2 * 'h800 + 8 * (128 * (layer % 2) + layer));
        write(addr, entry[31:0]);
        write(addr + 4, entry[63:32]);
      end
      foreach (none[l, k]) none[l][k] = '0;
      stubs = none;
      for (int layer = 0; layer < 5; layer++) stubs[layer][3] = stub_word(layer, 0, 0, 0);

      while (cycle % 36 != 0) step();
      send_event(0, none);
      t0 = cycle;
      send_event(1, stubs);
      while (cycle < t0 + model.latency() + 2) step();

      // sector 2 at row 31 and sector 3 at row 0, column 16, neither owns its fit
      seen = seen.find(f) with (f.t0 == t0 && f.link == 0);
      expect_equal(seen.size(), 1, "frame of the duplicate event");
      want = {1'b1, 9'(8), 14'(8064), 12'(0), 11'(-100), 7'h1F, 3'(5), 1'b0, 3'(2), 3'(5)};
      expect_equal(seen[0].data[1], want, "kept duplicate");
      expect_equal(seen[0].data[2], 0, "one track only");
      expect_equal(seen[0].data[33][47:40], 1, "event track count");
      expect_equal(model.counter(16'h0858), 1, "duplicate removal");
      expect_equal(model.counter(16'h0848), 0, "no ownership drop");
      expect_equal(model.counter(16'h0844), 0, "no fit reject");
      write(16'h0008, 32'h4);
      expect_equal(model.counter(16'h0858), 0, "duplicate removals cleared");
    endfunction

    function void run();
      test_crc();
      test_bins();
      test_peaks();
      test_ranking();
      test_fit_and_vertex();
      test_first_estimate();
      test_line_choice();
      test_lock();
      test_lock_after_reset();
      test_truncation();
      test_link_status();
      test_config_timing();
      test_cuts();
      test_registers();
      test_held_write_reset();
      test_duplicate_rule();
      test_track_ids();
      test_duplicate_event();
      $display("model self-test: %0d checks", checks);
    endfunction
  endclass

  logic clk;
  int   cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) $fatal(1, "watchdog");
  end

  initial begin
    model_test test;
    cycles = 0;
    test   = new();
    @(posedge clk);
    test.run();
    $display("TEST PASSED");
    $finish;
  end

endmodule
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
// verilator lint_on DECLFILENAME
