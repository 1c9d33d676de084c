package acc_tb_pkg;
  import bht_pkg::*;

  localparam int unsigned WindowSlots = 2 * Period;
  localparam longint NoStop = 64'h7fff_ffff_ffff;

  typedef struct {
    bit valid;
    int row;
    int col;
    bit [NumLayers-1:0] mask;
    int count;
  } peak_t;

  // one event as the sector sees it, with its expected results
  class sector_event;
    string name;
    longint t0;
    int unsigned number;
    bit [KWidth-1:0] k_field;
    bit [CountWidth-1:0] threshold;
    bit truncated;
    sector_stub_t pops[Period][2];
    longint stop_cycle = NoStop;
    bit checked_rows;
    bit checked_list;
    int overflow_pulses;

    bit [NumLayers-1:0] exp_mask[NumRows][NumCols];
    int exp_votes[NumRows][NumCols];
    peak_t exp_peaks[$];
    bit exp_overflow;

    function new(string name);
      this.name = name;
      for (int w = 0; w < Period; w++) begin
        for (int lane = 0; lane < 2; lane++) begin
          pops[w][lane] = null_stub();
        end
      end
    endfunction

    static function sector_stub_t null_stub();
      logic [63:0] bits;
      sector_stub_t stub;
      bits = {$urandom, $urandom};
      stub = bits[$bits(sector_stub_t)-1:0];
      stub.valid = 1'b0;
      return stub;
    endfunction

    function longint fill_start();
      return t0 + OfsFill;
    endfunction

    function longint scan_start();
      return t0 + OfsScan;
    endfunction

    // bin function as written in the specification
    function void bin_of(sector_stub_t stub, int c, output bit valid, output int row);
      longint p;
      longint phi0;
      longint shifted;
      p = (longint'(k_field) * longint'(stub.radius)) >> BinFracWidth;
      phi0 = 16 * longint'($signed(stub.phi)) - p * (2 * c - (NumCols - 1));
      shifted = phi0 >>> BinFracWidth;
      row = int'(shifted) + NumRows / 2;
      valid = (shifted >= -longint'(NumRows / 2)) && (shifted < longint'(NumRows / 2));
    endfunction

    function int layer_count(int r, int c);
      if (r < 0 || r >= NumRows || c < 0 || c >= NumCols) return 0;
      return $countones(exp_mask[r][c]);
    endfunction

    function void compute();
      int threshold_eff;
      int found;
      for (int r = 0; r < NumRows; r++) begin
        for (int c = 0; c < NumCols; c++) begin
          exp_mask[r][c]  = '0;
          exp_votes[r][c] = 0;
        end
      end

      // votes
      for (int w = 0; w < Period; w++) begin
        for (int lane = 0; lane < 2; lane++) begin
          sector_stub_t stub;
          stub = pops[w][lane];
          if (!stub.valid) continue;
          for (int c = int'(stub.col_lo); c <= int'(stub.col_hi); c++) begin
            bit valid;
            int row;
            bin_of(stub, c, valid, row);
            if (!valid) continue;
            exp_mask[row][c][stub.layer] = 1'b1;
            exp_votes[row][c]++;
          end
        end
      end

      // peaks, rows upwards and columns from high to low
      threshold_eff = (threshold == 0) ? 1 : int'(threshold);
      exp_peaks.delete();
      exp_overflow = 1'b0;
      found = 0;
      for (int r = 0; r < NumRows; r++) begin
        for (int c = NumCols - 1; c >= 0; c--) begin
          int n;
          n = layer_count(r, c);
          if (n < threshold_eff) continue;
          if (n <= layer_count(
                  r - 1, c - 1
              ) || n <= layer_count(
                  r - 1, c
              ) || n <= layer_count(
                  r - 1, c + 1
              ) || n <= layer_count(
                  r, c + 1
              ))
            continue;
          if (n < layer_count(
                  r, c - 1
              ) || n < layer_count(
                  r + 1, c - 1
              ) || n < layer_count(
                  r + 1, c
              ) || n < layer_count(
                  r + 1, c + 1
              ))
            continue;
          found++;
          if (found > NumCands) begin
            exp_overflow = 1'b1;
          end else begin
            exp_peaks.push_back('{1'b1, r, c, exp_mask[r][c],
                                (exp_votes[r][c] > 7) ? 7 : exp_votes[r][c]});
          end
        end
      end
    endfunction

    function int stub_count();
      int n = 0;
      for (int w = 0; w < Period; w++) begin
        for (int lane = 0; lane < 2; lane++) n += pops[w][lane].valid;
      end
      return n;
    endfunction
  endclass

  // stimulus
  class event_maker;
    int unsigned free_slots[$];

    function void open_slots();
      free_slots.delete();
      for (int unsigned i = 0; i < WindowSlots; i++) free_slots.push_back(i);
      free_slots.shuffle();
    endfunction

    function bit place_random(sector_event ev, sector_stub_t stub);
      int unsigned slot;
      if (free_slots.size() == 0) return 1'b0;
      slot = free_slots.pop_front();
      ev.pops[slot/2][slot%2] = stub;
      return 1'b1;
    endfunction

    // a stub voting in one column, at field constant zero every column gives the same row
    static function sector_stub_t point_stub(int row, int col, int layer);
      sector_stub_t stub;
      stub = sector_event::null_stub();
      stub.valid  = 1'b1;
      stub.layer  = 3'(layer);
      stub.radius = LayerRadius[layer];
      stub.phi    = LocalPhiWidth'((row - NumRows / 2) * 256 + 128);
      stub.col_lo = ColWidth'(col);
      stub.col_hi = ColWidth'(col);
      return stub;
    endfunction

    // layers 0 to count-1 on one bin, one stub per slot in order
    static function void fill_bin(sector_event ev, ref int slot, input int row, input int col,
                                  input int count);
      for (int layer = 0; layer < count; layer++) begin
        ev.pops[slot/2][slot%2] = point_stub(row, col, layer % NumLayers);
        slot++;
      end
    endfunction

    function sector_stub_t track_stub(bit [KWidth-1:0] k, int layer, int row, int col, int tol);
      sector_stub_t stub;
      longint p;
      longint target;
      longint scaled;
      int lo;
      int hi;
      stub = sector_event::null_stub();
      stub.valid = 1'b1;
      stub.layer = 3'(layer);
      stub.radius = RadiusWidth'(int'(LayerRadius[layer]) + $urandom_range(0, 40) - 20);
      p = (longint'(k) * longint'(stub.radius)) >> BinFracWidth;
      target = longint'(row - NumRows / 2) * 4096 + longint'($urandom_range(0, 4095));
      scaled = (target + p * (2 * col - (NumCols - 1))) / 16;
      if (scaled > 16383) scaled = 16383;
      if (scaled < -16384) scaled = -16384;
      stub.phi = LocalPhiWidth'(scaled);
      lo = col - tol;
      hi = col + tol;
      stub.col_lo = ColWidth'((lo < 0) ? 0 : lo);
      stub.col_hi = ColWidth'((hi > NumCols - 1) ? NumCols - 1 : hi);
      return stub;
    endfunction

    function sector_stub_t noise_stub();
      sector_stub_t stub;
      int a;
      int b;
      stub = sector_event::null_stub();
      stub.valid  = 1'b1;
      stub.layer  = 3'($urandom_range(0, NumLayers - 1));
      stub.radius = RadiusWidth'($urandom_range(300, 2300));
      stub.phi    = LocalPhiWidth'($urandom_range(0, 32767));
      a = $urandom_range(0, NumCols - 1);
      b = $urandom_range(0, NumCols - 1);
      stub.col_lo = ColWidth'((a < b) ? a : b);
      stub.col_hi = ColWidth'((a < b) ? b : a);
      return stub;
    endfunction

    function sector_event random_event(string name);
      sector_event ev;
      int tracks;
      int noise;
      int pick;
      ev   = new(name);
      pick = $urandom_range(0, 3);
      case (pick)
        0, 1: ev.k_field = 16'd7000;
        2: ev.k_field = KWidth'($urandom_range(0, 16000));
        default: ev.k_field = KWidth'($urandom_range(0, 2000));
      endcase
      ev.threshold = ($urandom_range(0, 1) == 1) ? 3'd5 : CountWidth'($urandom_range(0, 7));
      ev.truncated = 1'($urandom);
      open_slots();
      tracks = $urandom_range(0, 8);
      for (int t = 0; t < tracks; t++) begin
        int row = $urandom_range(2, NumRows - 3);
        int col = $urandom_range(0, NumCols - 1);
        int tol = $urandom_range(0, 5);
        for (int layer = 0; layer < NumLayers; layer++) begin
          if ($urandom_range(0, 99) < 85) begin
            void'(place_random(ev, track_stub(ev.k_field, layer, row, col, tol)));
          end
        end
      end
      noise = $urandom_range(0, WindowSlots);
      for (int i = 0; i < noise; i++) begin
        if (!place_random(ev, noise_stub())) break;
      end
      return ev;
    endfunction
  endclass

endpackage
