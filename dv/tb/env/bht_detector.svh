class bht_module;
  int index;
  int layer;
  int link;
  int local_id;
  int phi_index;
  int z_index;
  int radius;
  int phi_origin;
  int phi_width;
  int phi_pitch;
  int strips;
  int z_origin;
  int z_pitch;
  int bend_scale;
  bit enable = 1'b1;

  // z_origin is the centre of column 0, as the table holds it
  function int z_low();
    return z_origin - z_pitch / 2;
  endfunction

  function int column_of(real z);
    int column = int'($floor((z - z_low()) / z_pitch));
    if (column < 0) column = 0;
    if (column > 31) column = 31;
    return column;
  endfunction

  function bit holds(real phi, real z);
    return phi >= phi_origin && phi < phi_origin + phi_width && z >= z_low() &&
        z < z_low() + 32 * z_pitch;
  endfunction

  function word_t entry();
    word_t value = '0;
    value[63] = enable;
    value[62:60] = 3'(layer);
    value[59:48] = 12'(radius);
    value[47:34] = 14'(phi_origin);
    value[33:26] = 8'(phi_pitch);
    value[25:12] = 14'(z_origin);
    value[11:6] = 6'(z_pitch);
    value[5:0] = 6'(bend_scale);
    return value;
  endfunction
endclass

// bin coordinates of one stub copy
class bht_copy;
  int sector;
  int local_phi;
  int radius;
  int layer;
  int col_lo;
  int col_hi;
  int z;
endclass

// seven-layer barrel over one phi region of the detector
class bht_detector;
  real field = 3.8;
  real qpt_max = 1.0 / 3.0;
  real block_phi = 3.141592653589793 / 3.0;
  real vertex_sigma = 50.0;
  int phi_count[NumLayers] = '{4, 6, 8, 8, 12, 12, 16};
  int z_half[NumLayers];
  int z_count[NumLayers];
  int stagger = 6;

  bht_module modules[$];
  bht_module by_link[NumLinks][$];
  bht_module by_layer[NumLayers][$];
  bht_module by_entry[NumPairs][256];
  bht_config cfg;

  function new();
    build();
    cfg = default_config();
  endfunction

  function int nominal_radius(int layer);
    return int'(SpecLayerRadius[layer]);
  endfunction

  function void build();
    int index = 0;
    for (int layer = 0; layer < NumLayers; layer++) begin
      int radius = nominal_radius(layer);
      int length;
      int z_pitch;
      z_half[layer] = radius * 22 / 10 + 400;
      if (z_half[layer] > 8000) z_half[layer] = 8000;
      z_count[layer] = (2 * z_half[layer] + 2015) / 2016;

      // an even pitch puts every column centre on a whole radius unit
      z_pitch = 2 * ((2 * z_half[layer] + 64 * z_count[layer] - 1) / (64 * z_count[layer]));
      length = z_count[layer] * 32 * z_pitch;
      for (int i = 0; i < phi_count[layer]; i++) begin
        for (int j = 0; j < z_count[layer]; j++) begin
          bht_module m = new();
          int next_origin = (i + 1) * 16384 / phi_count[layer];
          m.index = index;
          m.layer = layer;
          m.phi_index = i;
          m.z_index = j;
          m.radius = radius + ((i % 2) ? stagger : -stagger);
          m.phi_origin = i * 16384 / phi_count[layer];
          m.phi_width = next_origin - m.phi_origin;
          m.phi_pitch = (m.phi_width * 16 + 1023) / 1024;
          m.strips = (m.phi_width * 16 + m.phi_pitch - 1) / m.phi_pitch;
          m.z_pitch = z_pitch;
          m.z_origin = -length / 2 + j * 32 * z_pitch + z_pitch / 2;
          m.bend_scale = ((i + j) % 2) ? -31 : 31;
          m.link = index % NumLinks;
          m.local_id = index / NumLinks;
          modules.push_back(m);
          by_link[m.link].push_back(m);
          by_layer[layer].push_back(m);
          by_entry[m.link/2][128*(m.link%2)+m.local_id] = m;
          index++;
        end
      end
    end
  endfunction

  function int k_value();
    real c = 0.299792458 * field / 2.0;
    return int'(c * 0.0005 * qpt_max * 1073741824.0 / (31.0 * block_phi));
  endfunction

  function bht_config default_config();
    bht_config value = new();
    value.k = k_value();
    value.qpt_gain = int'(16777216.0 / real'(value.k));
    value.bend_tol = 40;
    value.phi_margin = 2200;
    value.eta_margin = 128;
    value.peak_threshold = 5;
    value.min_layers = 4;
    return value;
  endfunction

  function word_t table_entry(int pair, int entry);
    if (by_entry[pair][entry] == null) return '0;
    return by_entry[pair][entry].entry();
  endfunction

  // phi of a track at a radius, global phi units
  function real track_phi(real phi0, real qpt_value, int radius);
    return phi0 + real'(cfg.k) * real'(radius) * qpt_value / 65536.0;
  endfunction

  function bht_module find_module(int layer, real phi, real z);
    foreach (by_layer[layer][i]) begin
      if (by_layer[layer][i].holds(phi, z)) return by_layer[layer][i];
    end
    return null;
  endfunction

  // digitize a crossing, null when outside every module
  function bht_stub make_stub(int layer, real phi0, real qpt_value, real z0, real tanl,
                              real bend_noise = 0.25);
    bht_module m;
    bht_stub   stub;
    real phi, z, bend;
    m = find_module(layer, track_phi(phi0, qpt_value, nominal_radius(layer)),
                    z0 + tanl * nominal_radius(layer));
    if (m == null) return null;
    phi = track_phi(phi0, qpt_value, m.radius);
    z   = z0 + tanl * m.radius;
    m   = find_module(layer, phi, z);
    if (m == null) return null;
    stub = new();
    stub.link = m.link;
    stub.module_id = m.local_id;
    stub.layer = layer;
    stub.strip = int'($floor((phi - m.phi_origin) * 16.0 / m.phi_pitch));
    if (stub.strip > m.strips - 1) stub.strip = m.strips - 1;
    stub.column = m.column_of(z);
    bend = 16.0 * qpt_value / m.bend_scale + bend_noise * gauss();
    stub.bend = int'(bend);
    if (stub.bend > 15) stub.bend = 15;
    if (stub.bend < -16) stub.bend = -16;
    return stub;
  endfunction

  function bht_stub noise_stub(int link);
    bht_module m = by_link[link][$urandom%by_link[link].size()];
    bht_stub   stub = new();
    stub.link = link;
    stub.module_id = m.local_id;
    stub.layer = m.layer;
    stub.strip = $urandom % m.strips;
    stub.column = $urandom % 32;
    stub.bend = urange(-16, 15);
    return stub;
  endfunction

  function bht_module stub_module(bht_stub stub);
    return by_entry[stub.link/2][128*(stub.link%2)+stub.module_id];
  endfunction

  // geometry lookup and sector copies of a stub
  function void copies(bht_stub stub, bht_config c, ref bht_copy list[$]);
    bht_module m = stub_module(stub);
    int phi, z, e, lo, hi, col_lo, col_hi;
    bit phi_in[2];
    list.delete();
    if (m == null || !m.enable) return;
    phi = (m.phi_origin + ((stub.strip * m.phi_pitch) >> 4)) % 16384;
    z = sign_extend(32'(m.z_origin + stub.column * m.z_pitch), 14);
    e = stub.bend * m.bend_scale;
    lo = e - c.bend_tol + 16 * (int'(NumCols) - 1);
    hi = e + c.bend_tol + 16 * (int'(NumCols) - 1);
    col_lo = floor_div(lo + 31, 32);
    if (col_lo < 0) col_lo = 0;
    col_hi = floor_div(hi, 32);
    if (col_hi > int'(NumCols) - 1) col_hi = int'(NumCols) - 1;
    if (col_lo > col_hi) return;
    phi_in[0] = phi < c.phi_boundary + c.phi_margin;
    phi_in[1] = phi >= c.phi_boundary - c.phi_margin;
    for (int e_index = 0; e_index < 4; e_index++) begin
      longint lhs = 512 * longint'(z);
      bit eta_in = 1'b1;
      if (e_index > 0) eta_in &= lhs >= longint'(c.eta_boundary[e_index] - c.eta_margin) * m.radius;
      if (e_index < 3)
        eta_in &= lhs < longint'(c.eta_boundary[e_index+1] + c.eta_margin) * m.radius;
      for (int p = 0; p < 2; p++) begin
        if (eta_in && phi_in[p]) begin
          bht_copy copy = new();
          copy.sector = 2 * e_index + p;
          copy.local_phi = sign_extend(32'(phi - c.phi_origin[p]), 15);
          copy.radius = m.radius;
          copy.layer = m.layer;
          copy.col_lo = col_lo;
          copy.col_hi = col_hi;
          copy.z = z;
          list.push_back(copy);
        end
      end
    end
  endfunction

  // row of a copy at a column, -1 when outside the array
  static function int bin_row(bht_copy copy, int k, int column);
    longint p = (longint'(k) * copy.radius) >>> 12;
    longint phi0 = 16 * longint'(copy.local_phi) - p * (2 * column - (int'(NumCols) - 1));
    longint row = (phi0 >>> 12) + int'(NumRows) / 2;
    if (row < 0 || row >= int'(NumRows)) return -1;
    return int'(row);
  endfunction
endclass
