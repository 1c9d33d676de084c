package assoc_tb_pkg;
  import bht_pkg::*;

  localparam int unsigned Reads = SectorCap / 2;
  localparam int unsigned BufferReady = Period + LatAssoc;

  // one event as the associator sees it
  class assoc_event;
    int                         id;
    logic          [       1:0] index;
    logic          [KWidth-1:0] k_field;
    link_status_e               status  [NumLinks];
    candidate_t                 cands   [NumCands];
    sector_flags_t              flags;
    sector_stub_t               stubs   [   Reads] [2];

    function new(int id, int slot);
      this.id = id;
      index   = 2'(slot);
      k_field = 16'd7000;
      foreach (status[i]) status[i] = LinkGood;
      foreach (cands[i]) cands[i] = '0;
      flags = '0;
      foreach (stubs[i, lane]) stubs[i][lane] = '0;
    endfunction

    function candidate_t random_cand();
      candidate_t cand;
      cand.valid = 1'b1;
      cand.row   = RowWidth'($urandom_range(NumRows - 1));
      cand.col   = ColWidth'($urandom_range(NumCols - 1));
      cand.mask  = NumLayers'($urandom);
      cand.count = CountWidth'($urandom);
      return cand;
    endfunction

    function sector_stub_t random_stub();
      sector_stub_t stub;
      int lo;
      int hi;
      stub.valid = 1'b1;
      stub.link = LinkIdWidth'($urandom_range(NumLinks - 1));
      stub.index = SlotIndexWidth'($urandom_range(StubsPerFrame - 1));
      stub.layer = 3'($urandom_range(NumLayers - 1));
      stub.radius = RadiusWidth'($urandom_range(4095, 300));
      stub.phi = LocalPhiWidth'($urandom);
      stub.z = ZWidth'($urandom);
      lo = $urandom_range(NumCols - 1);
      hi = $urandom_range(NumCols - 1);
      if (lo > hi) begin
        int swap = lo;
        lo = hi;
        hi = swap;
      end
      stub.col_lo = ColWidth'(lo);
      stub.col_hi = ColWidth'(hi);
      return stub;
    endfunction

    // a stub on the bin of a candidate, from the inverse of the bin function
    function sector_stub_t member_stub(candidate_t cand, int layer);
      sector_stub_t stub;
      for (int attempt = 0; attempt < 64; attempt++) begin
        longint p;
        longint phi0;
        longint f;
        stub = random_stub();
        stub.layer = 3'(layer);
        if (stub.col_lo > cand.col) stub.col_lo = cand.col;
        if (stub.col_hi < cand.col) stub.col_hi = cand.col;
        p = (longint'(k_field) * longint'(stub.radius)) >>> 12;
        phi0 = (longint'(cand.row) - 16) * 4096 + longint'($urandom_range(4095));
        f = (phi0 + p * (2 * longint'(cand.col) - 31)) >>> 4;
        if (f < -16384 || f > 16383) continue;
        stub.phi = LocalPhiWidth'(f);
        if (assoc_model::member(stub, k_field, cand)) return stub;
      end
      return stub;
    endfunction

    // random event with a share of member stubs
    function void randomize_all(int valid_cands, int member_percent, int bad_link_percent);
      int lanes_used;
      k_field = ($urandom_range(9) == 0) ? KWidth'(0) : KWidth'($urandom_range(20000));
      foreach (status[i]) begin
        status[i] = ($urandom_range(99) < bad_link_percent) ?
            link_status_e'($urandom_range(LinkDisabled, LinkMissing)) : LinkGood;
      end
      foreach (cands[i]) begin
        cands[i] = random_cand();
        cands[i].valid = i < valid_cands;
      end
      flags = sector_flags_t'($urandom);
      lanes_used = $urandom_range(2 * Reads);
      for (int i = 0; i < Reads; i++) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (2 * i + lane >= lanes_used) begin
            stubs[i][lane] = random_stub();
            stubs[i][lane].valid = 1'b0;
          end else if (valid_cands > 0 && $urandom_range(99) < member_percent) begin
            stubs[i][lane] =
                member_stub(cands[$urandom_range(valid_cands-1)], $urandom_range(NumLayers - 1));
          end else begin
            stubs[i][lane] = random_stub();
          end
        end
      end
    endfunction
  endclass

  // reference model of the association rule
  class assoc_model;
    static function bit bin_row(sector_stub_t stub, logic [KWidth-1:0] k_field, int col,
                                output int row, output int residual);
      longint p;
      longint phi0;
      p = (longint'(k_field) * longint'(stub.radius)) >>> 12;
      phi0 = 16 * longint'($signed(stub.phi)) - p * (2 * longint'(col) - 31);
      row = int'(phi0 >>> 12) + 16;
      residual = int'(phi0 & 4095) - 2048;
      return row >= 0 && row < NumRows;
    endfunction

    static function bit member(sector_stub_t stub, logic [KWidth-1:0] k_field, candidate_t cand);
      int row;
      int residual;
      if (!stub.valid || !cand.valid) return 0;
      if (cand.col < stub.col_lo || cand.col > stub.col_hi) return 0;
      if (!bin_row(stub, k_field, int'(cand.col), row, residual)) return 0;
      return row == int'(cand.row);
    endfunction

    // buffer contents after association, empty slots all zero
    static function void predict(assoc_event ev, output assoc_cand_t expected[NumCands]);
      int kept[NumCands][NumLayers];
      foreach (expected[k]) begin
        expected[k] = '0;
        expected[k].bin = ev.cands[k];
        foreach (kept[k][l]) kept[k][l] = 0;
      end
      for (int i = 0; i < Reads; i++) begin
        for (int lane = 0; lane < 2; lane++) begin
          sector_stub_t stub = ev.stubs[i][lane];
          if (!stub.valid) continue;
          if (int'(stub.link) >= NumLinks || ev.status[stub.link] != LinkGood) continue;
          if (int'(stub.layer) >= NumLayers) continue;
          for (int k = 0; k < NumCands; k++) begin
            int row;
            int residual;
            if (!member(stub, ev.k_field, ev.cands[k])) continue;
            if (kept[k][stub.layer] >= StubsPerLayer) continue;
            void'(bin_row(stub, ev.k_field, int'(ev.cands[k].col), row, residual));
            expected[k].stubs[stub.layer][kept[k][stub.layer]] = '{
                valid: 1'b1,
                residual: ResidualWidth'(residual),
                z: stub.z,
                id: '{link: stub.link, index: stub.index}
            };
            kept[k][stub.layer]++;
          end
        end
      end
    endfunction
  endclass

  // expected buffer contents of one parity over one window
  class assoc_record;
    assoc_event                 ev;
    int                         start;
    int                         stop;
    bit                         flushed;
    assoc_cand_t                expected[NumCands];
    bit          [NumCands-1:0] seen;

    function new(assoc_event ev, int start);
      this.ev = ev;
      this.start = start;
      stop = -1;
      flushed = 0;
      seen = '0;
      assoc_model::predict(ev, expected);
    endfunction

    function bit covers(int cycle);
      if (flushed || cycle < start + BufferReady) return 0;
      return stop < 0 || cycle < stop;
    endfunction

    // flags from T - 1 until the next event of the parity completes its own,
    // BufferReady - 1 cycles after that event's start (stop - LatAssoc)
    function bit flags_cover(int cycle);
      if (flushed || cycle < start + BufferReady - 1) return 0;
      return stop < 0 || cycle < stop - LatAssoc + BufferReady - 1;
    endfunction
  endclass

endpackage
