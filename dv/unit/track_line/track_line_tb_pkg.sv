package track_line_tb_pkg;
  import bht_pkg::*;

  // nominal radii of the seven layers, radius units
  localparam int Radius[NumLayers] = '{400, 600, 840, 1120, 1440, 1800, 2160};

  // candidates of one event for the two sectors of a pipe
  class line_event;
    int                id;
    logic        [1:0] index;
    int                min_layers;
    int                phi_origin [2];
    assoc_cand_t       cands      [2] [NumCands];

    function new(int id, int slot);
      this.id = id;
      index = 2'(slot);
      min_layers = 4;
      phi_origin = '{4096, 12288};
      foreach (cands[side, k]) cands[side][k] = '0;
    endfunction

    static function assoc_stub_t random_stub(int z_span);
      assoc_stub_t stub;
      stub.valid = 1'b1;
      stub.residual = ResidualWidth'($urandom);
      stub.z = ZWidth'($urandom_range(2 * z_span) - z_span);
      stub.id = '{link: LinkIdWidth'($urandom_range(NumLinks - 1)),
                  index: SlotIndexWidth'($urandom_range(StubsPerFrame - 1))};
      return stub;
    endfunction

    function void randomize_all();
      min_layers = $urandom_range(7);
      phi_origin[0] = $urandom_range(16383);
      phi_origin[1] = $urandom_range(16383);
      foreach (cands[side, k]) begin
        int z_span = ($urandom_range(3) == 0) ? 8191 : 600;
        cands[side][k] = '0;
        cands[side][k].bin = candidate_t'($urandom);
        cands[side][k].bin.valid = $urandom_range(4) != 0;
        for (int layer = 0; layer < NumLayers; layer++) begin
          int kept = $urandom_range(2);
          if ($urandom_range(2) == 0) kept = 0;
          for (int slot = 0; slot < kept; slot++) begin
            cands[side][k].stubs[layer][slot] = random_stub(z_span);
          end
        end
      end
    endfunction
  endclass

  // reference arithmetic of the build without the estimator
  class line_model;
    static function int recip(int inner, int outer);
      int diff = Radius[outer] - Radius[inner];
      return ((1 << 21) + diff) / (2 * diff);
    endfunction

    static function int sat(longint value, int bits);
      longint top = (longint'(1) << (bits - 1)) - 1;
      if (value > top) return int'(top);
      if (value < -top - 1) return int'(-top - 1);
      return int'(value);
    endfunction

    static function void predict(assoc_cand_t cand, int min_layers, int phi_origin, int sector,
                                 int index, output track_lane_t lane, output bit reject);
      logic [NumLayers-1:0] mask;
      int layers;
      int inner;
      int outer;
      longint z_inner;
      longint z_outer;
      int tanl;
      int z0;
      mask   = '0;
      layers = 0;
      inner  = -1;
      outer  = -1;
      for (int layer = 0; layer < NumLayers; layer++) begin
        assoc_stub_t first = cand.stubs[layer][0];
        assoc_stub_t second = cand.stubs[layer][1];
        if (first.valid || second.valid) begin
          mask[layer] = 1'b1;
          layers++;
          if (inner < 0) inner = layer;
          outer = layer;
        end
      end
      tanl = 0;
      z0   = 0;
      if (inner >= 0) begin
        assoc_stub_t stub_inner = cand.stubs[inner][0];
        assoc_stub_t stub_outer = cand.stubs[outer][0];
        z_inner = longint'(stub_inner.z);
        z_outer = longint'(stub_outer.z);
        if (inner == outer) begin
          z0 = sat(z_inner, Z0Width);
        end else begin
          tanl = sat(((z_outer - z_inner) * recip(inner, outer)) >>> 11, TanlWidth);
          z0   = sat(z_inner - ((longint'(Radius[inner]) * tanl) >>> 9), Z0Width);
        end
      end
      lane = '0;
      lane.sector = 3'(sector);
      lane.cand = 4'(index);
      lane.track.valid = cand.bin.valid && layers != 0 && layers >= min_layers;
      lane.track.qpt = QptWidth'(8 * (2 * int'(cand.bin.col) - 31));
      lane.track.phi0 = TrackPhiWidth'(phi_origin + 256 * (int'(cand.bin.row) - 16) + 128);
      lane.track.tanl = TanlWidth'(tanl);
      lane.track.z0 = Z0Width'(z0);
      lane.track.mask = mask;
      lane.track.quality = QualityWidth'(layers);
      lane.track.count = cand.bin.count;
      for (int layer = 0; layer < NumLayers; layer++) begin
        if (mask[layer]) lane.stub_id[layer] = cand.stubs[layer][0].id;
      end
      reject = cand.bin.valid && (layers == 0 || layers < min_layers);
    endfunction
  endclass

endpackage
