class bht_event_gen;
  bht_detector detector;
  real layer_efficiency = 0.97;
  real eta_max = 1.4;
  real qpt_fraction = 1.0;
  real bend_noise = 0.25;
  int phi0_guard = 0;
  real phi0_window = 0.0;
  real boundary_fraction = 0.0;
  int track_count;
  bit [15:0] next_id;

  function new(bht_detector detector);
    this.detector = detector;

    // the reduced array covers a quarter of the q/pt range and a band of rows around each phi
    // origin, so tracks are drawn there to reach it
    if (ReducedSize) begin
      qpt_fraction = real'(NumCols - 1) / 31.0;
      phi0_window  = 256.0 * (NumRows / 2 - 1);
    end
  endfunction

  function bht_event new_event();
    bht_event ev = new();
    ev.id = next_id;
    next_id++;
    return ev;
  endfunction

  function bht_track_truth draw_track(real z0, int vertex);
    bht_track_truth track = new();
    track.index = track_count++;
    track.vertex = vertex;
    track.qpt_value = uniform(-31.0, 31.0) * qpt_fraction;
    track.charge = (track.qpt_value >= 0.0) ? 1 : -1;
    track.pt = 31.0 / (detector.qpt_max * ((track.qpt_value < 0.0) ? -track.qpt_value : track.qpt_value) + 1e-9);
    if (phi0_window > 0.0)
      track.phi0 = detector.cfg.phi_origin[$urandom%2] + uniform(-phi0_window, phi0_window);
    else track.phi0 = uniform(phi0_guard, 16384 - phi0_guard);
    track.eta = uniform(-eta_max, eta_max);
    track.tanl = ($exp(track.eta) - $exp(-track.eta)) / 2.0;
    track.z0 = z0;
    if (uniform(0.0, 1.0) < boundary_fraction) to_boundary(track);
    return track;
  endfunction

  // moves a track onto the phi boundary or one of the eta boundaries of the configuration
  function void to_boundary(bht_track_truth track);
    bht_config c = detector.cfg;
    if ($urandom % 2) begin
      track.phi0 = c.phi_boundary + uniform(-768.0, 768.0);
    end else begin
      track.tanl = c.eta_boundary[urange(1, 3)] / 512.0 + uniform(-0.1, 0.1);
      track.eta = $ln(track.tanl + $sqrt(track.tanl * track.tanl + 1.0));
    end
  endfunction

  // distance to the nearest sector boundary, in rows for phi and in units of 0.1 for tan lambda,
  // below 1 for a track that to_boundary could have drawn
  function real boundary_distance(bht_track_truth track);
    bht_config c = detector.cfg;
    real distance = (track.phi0 - c.phi_boundary) / 768.0;
    if (distance < 0.0) distance = -distance;
    for (int e = 1; e <= 3; e++) begin
      real d = (track.tanl - c.eta_boundary[e] / 512.0) / 0.1;
      if (d < 0.0) d = -d;
      if (d < distance) distance = d;
    end
    return distance;
  endfunction

  // stubs of a track, one per layer crossed and kept
  function void add_track(bht_event ev, bht_track_truth track, real efficiency = -1.0);
    if (efficiency < 0.0) efficiency = layer_efficiency;
    track.index = ev.tracks.size();
    ev.tracks.push_back(track);
    for (int layer = 0; layer < NumLayers; layer++) begin
      bht_stub stub;
      if (uniform(0.0, 1.0) > efficiency) continue;
      stub =
          detector.make_stub(layer, track.phi0, track.qpt_value, track.z0, track.tanl, bend_noise);
      if (stub == null) continue;
      stub.track = track.index;
      ev.link_stubs[stub.link].push_back(stub);
    end
  endfunction

  function void add_noise(bht_event ev, int count);
    int tries = 0;
    while (count > 0 && tries < 10000) begin
      int link = $urandom % NumLinks;
      tries++;
      if (ev.link_stubs[link].size() >= StubsPerFrame) continue;
      ev.link_stubs[link].push_back(detector.noise_stub(link));
      count--;
    end
  endfunction

  function void shuffle_links(bht_event ev);
    foreach (ev.link_stubs[l]) ev.link_stubs[l].shuffle();
  endfunction

  // primary vertex, pile-up vertices and noise
  function bht_event physics_event(int primary_tracks, int pileup_vertices, int pileup_tracks,
                                   int noise);
    bht_event ev = new_event();
    real z;
    z = detector.vertex_sigma * gauss();
    ev.vertex_z.push_back(z);
    ev.primary_vertex = 0;
    for (int t = 0; t < primary_tracks; t++) add_track(ev, draw_track(z, 0));
    for (int v = 1; v <= pileup_vertices; v++) begin
      z = detector.vertex_sigma * gauss();
      ev.vertex_z.push_back(z);
      for (int t = 0; t < pileup_tracks; t++) add_track(ev, draw_track(z, v));
    end
    shuffle_links(ev);
    add_noise(ev, noise);
    ev.finalize();
    return ev;
  endfunction

  // every slot of every link valid
  function bht_event full_event(int tracks);
    bht_event ev = new_event();
    real z = detector.vertex_sigma * gauss();
    ev.vertex_z.push_back(z);
    for (int t = 0; t < tracks; t++) add_track(ev, draw_track(z, 0));
    shuffle_links(ev);
    for (int l = 0; l < NumLinks; l++) begin
      while (ev.link_stubs[l].size() < StubsPerFrame)
      ev.link_stubs[l].push_back(detector.noise_stub(l));
    end
    ev.finalize();
    return ev;
  endfunction

  function bht_event empty_event();
    bht_event ev = new_event();
    ev.finalize();
    return ev;
  endfunction

  // stub of a layer that lands in one sector at one bin, null when none is found
  function bht_stub stub_for_bin(int sector, int row, int column, int layer, bht_config c,
                                 int link = -1, bit single = 1);
    int p = sector % 2;
    int e_index = sector / 2;
    real tanl_center[4] = '{-1.6, -0.5, 0.5, 1.6};
    int qv = 2 * column - (int'(NumCols) - 1);
    for (int attempt = 0; attempt < 400; attempt++) begin
      bht_module m;
      bht_stub   stub;
      bht_copy   list [$];
      int offset, fraction;
      real phi, z, tanl;
      longint pk;
      bit hit;
      fraction = urange(1024, 3071);
      pk = (longint'(c.k) * detector.nominal_radius(layer)) >>> 12;
      offset = floor_div((row - int'(NumRows) / 2) * 4096 + fraction + int'(pk * qv), 16);
      phi = c.phi_origin[p] + offset;
      tanl = tanl_center[e_index] + uniform(-0.1, 0.1);
      z = tanl * detector.nominal_radius(layer);
      if (phi < 0 || phi >= 16384) continue;
      m = detector.find_module(layer, phi, z);
      if (m == null) continue;
      if (link >= 0 && m.link != link) continue;
      stub = new();
      stub.link = m.link;
      stub.module_id = m.local_id;
      stub.layer = layer;
      pk = (longint'(c.k) * m.radius) >>> 12;
      offset = floor_div((row - int'(NumRows) / 2) * 4096 + fraction + int'(pk * qv), 16);
      phi = c.phi_origin[p] + offset;
      if (phi < m.phi_origin || phi >= m.phi_origin + m.phi_width) continue;
      stub.strip = int'($floor((phi - m.phi_origin) * 16.0 / m.phi_pitch));
      if (stub.strip >= m.strips) continue;
      stub.column = m.column_of(z);
      stub.bend   = int'($floor(16.0 * qv / m.bend_scale + 0.5));
      if (stub.bend > 15) stub.bend = 15;
      if (stub.bend < -16) stub.bend = -16;
      detector.copies(stub, c, list);
      if (single && list.size() != 1) continue;
      hit = 0;
      foreach (list[i]) begin
        if (list[i].sector == sector && column >= list[i].col_lo && column <= list[i].col_hi &&
            bht_detector::bin_row(
                list[i], c.k, column
            ) == row)
          hit = 1;
      end
      if (hit) return stub;
    end
    return null;
  endfunction

  // track with given parameters, for boundary sweeps
  function bht_track_truth track_at(real phi0, real tanl, real z0, real qpt_value, int vertex = 0);
    bht_track_truth track = new();
    track.index = track_count++;
    track.vertex = vertex;
    track.qpt_value = qpt_value;
    track.charge = (qpt_value >= 0.0) ? 1 : -1;
    track.pt = 31.0 / (detector.qpt_max * ((qpt_value < 0.0) ? -qpt_value : qpt_value) + 1e-9);
    track.phi0 = phi0;
    track.tanl = tanl;
    track.eta = $ln(tanl + $sqrt(tanl * tanl + 1.0));
    track.z0 = z0;
    return track;
  endfunction
endclass
