class bht_out_track;
  word_t word;
  int rank;
  int qpt;
  int phi0;
  int tanl;
  int z0;
  int mask;
  int quality;
  int vertex;
  int sector;
  int count;

  function new(word_t word, int rank);
    this.word = word;
    this.rank = rank;
    qpt = sign_extend(32'(word[62:54]), 9);
    phi0 = int'(word[53:40]);
    tanl = sign_extend(32'(word[39:28]), 12);
    z0 = sign_extend(32'(word[27:17]), 11);
    mask = int'(word[16:10]);
    quality = int'(word[9:7]);
    vertex = int'(word[6]);
    sector = int'(word[5:3]);
    count = int'(word[2:0]);
  endfunction

  function string describe();
    return $sformatf(
        "rank %0d sector %0d qpt %0d phi0 %0d tanl %0d z0 %0d mask %07b quality %0d count %0d vertex %0d",
        rank,
        sector,
        qpt,
        phi0,
        tanl,
        z0,
        mask,
        quality,
        count,
        vertex
    );
  endfunction
endclass

class bht_out_event;
  bit [15:0] id;
  longint start_cycle;
  word_t header;
  word_t frames[NumOutLinks][OutFrameWords];
  int links_done;
  bht_out_track tracks[$];
  int event_tracks;
  bit vertex_tagged;
  int vertex_bin;
  bit [7:0] overflow;
  bit [7:0] truncated;
  bit resync;
  bit [17:0] link_error;
  bit table_error;
  bit tolerated;

  function void decode();
    id = header[59:44];
    vertex_tagged = header[43];
    vertex_bin = int'(header[42:35]);
    overflow = header[34:27];
    truncated = header[26:19];
    resync = header[18];
    link_error = header[17:0];
    event_tracks = int'(frames[0][OutFrameWords-1][47:40]);
    table_error = frames[0][OutFrameWords-1][48];
    tracks.delete();
    for (int slot = 0; slot < OutSlots; slot++) begin
      for (int l = 0; l < NumOutLinks; l++) begin
        if (frames[l][slot+1][63]) begin
          bht_out_track track = new(frames[l][slot+1], NumOutLinks * slot + l);
          tracks.push_back(track);
        end
      end
    end
  endfunction
endclass

// decodes the four output links and checks framing and crc on its own
class bht_out_monitor;
  int errors;
  string error_log[$];
  bit collecting[NumOutLinks];
  int position[NumOutLinks];
  longint frame_start[NumOutLinks];
  word_t words[NumOutLinks][OutFrameWords];
  bht_out_event open_events[longint];
  bht_out_event events[$];
  int frames_seen;
  int cut_frames;
  bit allow_cut;

  // frame slots of events whose words are not checked
  longint quiet_from[$];
  longint quiet_to[$];
  bit quiet_now;

  function void tolerate(longint from, longint to);
    quiet_from.push_back(from);
    quiet_to.push_back(to);
  endfunction

  function bit cycle_quiet(longint cycle);
    foreach (quiet_from[i]) if (cycle >= quiet_from[i] && cycle <= quiet_to[i]) return 1;
    return 0;
  endfunction

  function void fail(string message);
    if (quiet_now) return;
    errors++;
    if (error_log.size() < 40) error_log.push_back(message);
  endfunction

  function void reset_links();
    foreach (collecting[l]) begin
      if (collecting[l]) cut_frames++;
      collecting[l] = 0;
    end
    open_events.delete();
  endfunction

  function void sample (longint cycle, bit [NumOutLinks-1:0] valid, bit [NumOutLinks-1:0] ctrl,
                        word_t data[NumOutLinks]);
    for (int l = 0; l < NumOutLinks; l++) begin
      quiet_now = cycle_quiet(cycle) || (collecting[l] && cycle_quiet(frame_start[l]));
      if (!collecting[l]) begin
        if (!valid[l]) continue;
        if (!ctrl[l] || data[l][63:60] != 4'hA) begin
          fail($sformatf(
               "cycle %0d link %0d word outside a frame (ctrl %0d data %h)",
               cycle,
               l,
               ctrl[l],
               data[l]
               ));
          continue;
        end
        collecting[l] = 1;
        position[l] = 0;
        frame_start[l] = cycle;
      end
      if (!valid[l]) begin
        if (!allow_cut)
          fail($sformatf("cycle %0d link %0d frame cut after %0d words", cycle, l, position[l]));
        cut_frames++;
        collecting[l] = 0;
        continue;
      end
      if (ctrl[l] != (position[l] == 0 || position[l] == OutFrameWords - 1))
        fail($sformatf("cycle %0d link %0d word %0d has ctrl %0d", cycle, l, position[l], ctrl[l]));
      words[l][position[l]] = data[l];
      position[l]++;
      if (position[l] == OutFrameWords) begin
        collecting[l] = 0;
        frame_done(l, cycle);
      end
    end
    quiet_now = 0;
  endfunction

  function void frame_done(int link, longint cycle);
    bit [31:0] crc = 32'hFFFF_FFFF;
    word_t trailer = words[link][OutFrameWords-1];
    int valid_slots = 0;
    bht_out_event ev;
    frames_seen++;
    for (int k = 0; k < OutFrameWords - 1; k++) crc = tb_crc_word(crc, words[link][k]);
    if (trailer[63:60] != 4'hC)
      fail($sformatf("cycle %0d link %0d trailer kind %h", cycle, link, trailer[63:60]));
    if (trailer[31:0] != crc)
      fail($sformatf(
           "cycle %0d link %0d trailer crc %h, computed %h", cycle, link, trailer[31:0], crc));
    if (trailer[59:49] != 0 || trailer[39:38] != 0)
      fail($sformatf("cycle %0d link %0d trailer reserved bits set", cycle, link));
    for (int k = 1; k <= OutSlots; k++) begin
      if (words[link][k][63]) begin
        valid_slots++;
        if (k > valid_slots)
          fail($sformatf("cycle %0d link %0d track slot %0d after an empty slot", cycle, link, k - 1
               ));
      end else if (words[link][k] != 0) begin
        fail($sformatf("cycle %0d link %0d empty slot %0d not zero", cycle, link, k - 1));
      end
    end
    if (trailer[37:32] != valid_slots)
      fail($sformatf(
           "cycle %0d link %0d trailer says %0d tracks, frame has %0d",
           cycle,
           link,
           trailer[37:32],
           valid_slots
           ));
    if (!open_events.exists(frame_start[link])) begin
      ev = new();
      ev.start_cycle = frame_start[link];
      ev.header = words[link][0];
      open_events[frame_start[link]] = ev;
    end
    ev = open_events[frame_start[link]];
    if (ev.header != words[link][0])
      fail($sformatf(
           "cycle %0d link %0d header %h differs from link 0's %h",
           cycle,
           link,
           words[link][0],
           ev.header
           ));
    ev.frames[link] = words[link];
    ev.links_done++;
    if (ev.links_done == NumOutLinks) begin
      open_events.delete(frame_start[link]);
      ev.decode();
      event_done(ev);
    end
  endfunction

  // outcomes that the output frame format fixes
  function void event_done(bht_out_event ev);
    int total = 0;
    for (int l = 0; l < NumOutLinks; l++) total += int'(ev.frames[l][OutFrameWords-1][37:32]);
    for (int l = 1; l < NumOutLinks; l++) begin
      if (ev.frames[l][OutFrameWords-1][47:40] != ev.frames[0][OutFrameWords-1][47:40])
        fail($sformatf("event %0d trailers disagree on the track count", ev.id));
      if (ev.frames[l][OutFrameWords-1][48] != ev.frames[0][OutFrameWords-1][48])
        fail($sformatf("event %0d trailers disagree on the table error bit", ev.id));
    end
    ev.tolerated = quiet_now;
    if (total != ev.event_tracks || ev.tracks.size() != total)
      fail($sformatf("event %0d track count %0d, links carry %0d", ev.id, ev.event_tracks, total));
    foreach (ev.tracks[i]) begin
      if (ev.tracks[i].rank != i) fail($sformatf("event %0d rank %0d missing", ev.id, i));
      if (i > 0) begin
        bht_out_track a = ev.tracks[i-1];
        bht_out_track b = ev.tracks[i];
        if (a.quality < b.quality || (a.quality == b.quality && a.sector > b.sector))
          fail($sformatf("event %0d ranks %0d and %0d out of order", ev.id, i - 1, i));
      end
    end
    if (!ev.vertex_tagged && ev.vertex_bin != 0)
      fail($sformatf("event %0d untagged with a vertex bin", ev.id));
    events.push_back(ev);
  endfunction
endclass
