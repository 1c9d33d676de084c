class bht_stub;
  int link;
  int module_id;
  int strip;
  int column;
  int bend;
  int layer;
  int track = -1;
  bit sent;

  function word_t word();
    word_t value = '0;
    value[63] = 1'b1;
    value[62:56] = 7'(module_id);
    value[55:46] = 10'(strip);
    value[45:41] = 5'(column);
    value[40:36] = 5'(bend);
    value[35:0] = {$urandom, 4'($urandom)};
    return value;
  endfunction
endclass

class bht_track_truth;
  int index;
  int vertex;
  int charge;
  real pt;
  real eta;
  real qpt_value;  // column-value units, -31 to 31
  real phi0;  // global phi units
  real z0;  // radius units
  real tanl;
  bit [6:0] layers_hit;
  bit found;

  function int layer_count();
    return popcount(int'(layers_hit));
  endfunction

  function string describe();
    return $sformatf(
        "track %0d pt %0.2f q %0d phi0 %0.1f eta %0.3f z0 %0.1f qpt %0.2f layers %07b",
        index,
        pt,
        charge,
        phi0,
        eta,
        z0,
        qpt_value,
        layers_hit
    );
  endfunction
endclass

class bht_event;
  bit [15:0] id;
  bht_stub link_stubs[NumLinks][$];
  bht_stub slots[NumLinks][StubsPerFrame];
  bht_track_truth tracks[$];
  real vertex_z[$];
  int primary_vertex;

  function int stub_count();
    int n = 0;
    foreach (slots[l, k]) if (slots[l][k] != null) n++;
    return n;
  endfunction

  // place each link's stubs into slots, nulls spread at random
  function void finalize(bit packed_slots = 0);
    foreach (slots[l, k]) slots[l][k] = null;
    foreach (tracks[t]) tracks[t].layers_hit = '0;
    for (int l = 0; l < NumLinks; l++) begin
      int n = link_stubs[l].size();
      int free = StubsPerFrame;
      int slot = 0;
      if (n > StubsPerFrame) n = StubsPerFrame;
      for (int i = 0; i < link_stubs[l].size(); i++) link_stubs[l][i].sent = (i < n);
      for (int i = 0; i < n; i++) begin
        int skip = 0;
        if (!packed_slots) skip = $urandom % (free - (n - i) + 1);
        slot += skip;
        free -= skip + 1;
        slots[l][slot] = link_stubs[l][i];
        slot++;
      end
    end
    foreach (slots[l, k]) begin
      if (slots[l][k] != null && slots[l][k].track >= 0)
        tracks[slots[l][k].track].layers_hit[slots[l][k].layer] = 1'b1;
    end
  endfunction

  function word_t slot_word(int link, int slot);
    if (slots[link][slot] == null) return {1'b0, 27'($urandom), 36'(0)};
    return slots[link][slot].word();
  endfunction
endclass
