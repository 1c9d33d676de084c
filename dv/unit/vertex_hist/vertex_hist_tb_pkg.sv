package vertex_hist_tb_pkg;
  import bht_pkg::*;

  localparam int Bins = NumVertexBins;
  localparam int BinMax = 65535;
  localparam int WeightMax = 255;
  localparam int TopWeightIndex = NumWeights - 1;
  localparam int Z0Min = -(1 << (Z0Width - 1));
  localparam int Z0Max = (1 << (Z0Width - 1)) - 1;
  localparam int QptMin = -(1 << (QptWidth - 1));
  localparam int QptMax = (1 << (QptWidth - 1)) - 1;

  function automatic cfg_t random_cfg();
    cfg_t cfg;
    for (int bit_index = 0; bit_index < $bits(cfg_t); bit_index += 32) begin
      cfg[bit_index+:32] = $urandom;
    end
    return cfg;
  endfunction

  function automatic int random_sign();
    return $urandom_range(1) == 1 ? 1 : -1;
  endfunction

  // a q/pt whose weight index is the given one, either sign
  function automatic int qpt_of_index(int index);
    int magnitude;
    int sign = random_sign();
    if (index < TopWeightIndex) begin
      magnitude = 8 * index + int'($urandom_range(7));
    end else begin
      magnitude = 8 * TopWeightIndex + int'($urandom_range(-QptMin - 8 * TopWeightIndex));
      if (magnitude > QptMax) sign = -1;
    end
    return sign * magnitude;
  endfunction

  function automatic int z0_of_bin(int bin);
    return 8 * bin + Z0Min + int'($urandom_range(7));
  endfunction

  function automatic link_status_e random_status();
    return link_status_e'($urandom_range(int'(LinkDisabled)));
  endfunction

  function automatic event_desc_t random_desc();
    event_desc_t desc;
    desc.event_id = EventIdWidth'($urandom);
    desc.resync = 1'($urandom);
    for (int link = 0; link < NumLinks; link++) desc.link_status[link] = random_status();
    return desc;
  endfunction

  // reference for the Vertex section of the interface specification
  class vertex_model;

    static function int bin_of(int z0);
      return (z0 + 1024) >>> 3;
    endfunction

    static function int weight_index(int qpt);
      int magnitude = qpt < 0 ? -qpt : qpt;
      int index = magnitude >> 3;
      return index > TopWeightIndex ? TopWeightIndex : index;
    endfunction

    static function int weight_of(cfg_t cfg, int qpt);
      return int'(cfg.vertex_weight[weight_index(qpt)]);
    endfunction

    static function void histogram_of(cfg_t cfg, track_lane_t entries[], ref int histogram[Bins]);
      foreach (histogram[bin]) histogram[bin] = 0;
      foreach (entries[address]) begin
        int bin;
        if (!entries[address].track.valid) continue;
        bin = bin_of(int'(entries[address].track.z0));
        histogram[bin] += weight_of(cfg, int'(entries[address].track.qpt));
        if (histogram[bin] > BinMax) histogram[bin] = BinMax;
      end
    endfunction

    static function int window_sum(int histogram[Bins], int bin);
      int sum = 0;
      for (int neighbour = bin - 1; neighbour <= bin + 1; neighbour++) begin
        if (neighbour >= 0 && neighbour < Bins) sum += histogram[neighbour];
      end
      return sum;
    endfunction

    static function vertex_result_t predict(cfg_t cfg, track_lane_t entries[]);
      int histogram[Bins];
      int best = 0;
      int best_sum = -1;
      vertex_result_t result = '0;
      histogram_of(cfg, entries, histogram);
      foreach (entries[address]) begin
        if (entries[address].track.valid) result.found = 1'b1;
      end
      result.window = cfg.vertex_window;
      if (!result.found) return result;
      for (int bin = 0; bin < Bins; bin++) begin
        int sum = window_sum(histogram, bin);
        if (sum > best_sum) begin
          best_sum = sum;
          best = bin;
        end
      end
      result.bin = 8'(best);
      return result;
    endfunction

    static function bit primary(vertex_result_t result, int z0);
      int distance = bin_of(z0) - int'(result.bin);
      if (distance < 0) distance = -distance;
      return result.found && distance <= int'(result.window);
    endfunction

  endclass

  // one event as the merger presents it: kept tracks by address, and the
  // output buffer in rank order
  class vertex_event;
    int id;
    logic [1:0] index;
    int start;
    int cut;
    bit dropped;
    string label;
    cfg_t cfg;
    event_desc_t desc;
    merge_summary_t summary;
    track_lane_t entries[];
    track_lane_t ranked[OutSlots][NumOutLinks];
    vertex_result_t expected;

    function new(int id, int index, int size, cfg_t cfg, string label);
      this.id = id;
      this.index = 2'(index);
      this.cfg = cfg;
      this.label = label;
      this.start = -1;
      this.cut = -1;
      this.dropped = 1'b0;
      entries = new[size];
      foreach (entries[address]) entries[address] = random_entry(1'b0);
      desc = random_desc();
      summary = '0;
    endfunction

    // a kept track carries random fields, which the egress copies into its word
    static function track_lane_t random_entry(bit valid);
      track_lane_t entry;
      for (int bit_index = 0; bit_index < $bits(track_lane_t); bit_index += 32) begin
        entry[bit_index+:32] = $urandom;
      end
      entry.track.valid = valid;
      return entry;
    endfunction

    function int size();
      return entries.size();
    endfunction

    function int kept();
      int count = 0;
      foreach (entries[address]) count += int'(entries[address].track.valid);
      return count;
    endfunction

    function bit is_free(int address);
      return !entries[address].track.valid;
    endfunction

    function int free_address();
      int address;
      if (kept() == size()) $fatal(1, "setup: event %0d has no free address", id);
      do address = $urandom_range(size() - 1); while (!is_free(address));
      return address;
    endfunction

    function void put(int address, int qpt, int z0);
      track_lane_t entry = random_entry(1'b1);
      if (qpt < QptMin || qpt > QptMax || z0 < Z0Min || z0 > Z0Max) begin
        $fatal(1, "setup: track q/pt %0d z0 %0d out of range", qpt, z0);
      end
      entry.track.qpt = QptWidth'(qpt);
      entry.track.z0 = Z0Width'(z0);
      entries[address] = entry;
    endfunction

    function void put_any(int qpt, int z0);
      put(free_address(), qpt, z0);
    endfunction

    // several tracks of one weight index in one bin
    function void stack(int count, int index, int bin);
      repeat (count) put_any(qpt_of_index(index), z0_of_bin(bin));
    endfunction

    function void finish();
      int count = kept();
      expected = vertex_model::predict(cfg, entries);
      summary.event_tracks = 8'(count);
      for (int link = 0; link < NumOutLinks; link++) begin
        summary.link_tracks[link] = 6'((count + NumOutLinks - 1 - link) / NumOutLinks);
      end
      summary.truncated = NumSectors'($urandom);
      summary.overflow = NumSectors'($urandom);

      // rank r goes to link r mod 4, slot r div 4, here in address order
      foreach (ranked[slot, link]) ranked[slot][link] = '0;
      count = 0;
      foreach (entries[address]) begin
        if (!entries[address].track.valid) continue;
        if (count < OutSlots * NumOutLinks) begin
          ranked[count/NumOutLinks][count%NumOutLinks] = entries[address];
        end
        count++;
      end
    endfunction

    function out_header_t header(bit vertex_enable);
      out_header_t word;
      word.kind = KindHeader;
      word.event_id = desc.event_id;
      word.vertex_tagged = vertex_enable && expected.found;
      word.vertex_bin = vertex_enable ? expected.bin : '0;
      word.overflow = summary.overflow;
      word.truncated = summary.truncated;
      word.resync = desc.resync;
      for (int link = 0; link < NumLinks; link++) begin
        word.link_error[link] = desc.link_status[link] != LinkGood &&
            desc.link_status[link] != LinkDisabled;
      end
      return word;
    endfunction

    function track_word_t track_word(track_lane_t entry, bit vertex_enable);
      track_word_t word = '0;
      if (!entry.track.valid) return word;
      word.valid = 1'b1;
      word.qpt = entry.track.qpt;
      word.phi0 = entry.track.phi0[PhiWidth-1:0];
      word.tanl = entry.track.tanl;
      word.z0 = entry.track.z0;
      word.mask = entry.track.mask;
      word.quality = entry.track.quality;
      word.vertex = vertex_enable && vertex_model::primary(expected, int'(entry.track.z0));
      word.sector = entry.sector;
      word.count = entry.track.count;
      return word;
    endfunction

  endclass

endpackage
