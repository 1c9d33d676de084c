// compares every output word with the model's frames, cycle by cycle
class bht_scoreboard;
  bht_model model;
  bht_out_frame pending[NumOutLinks][$];
  int errors;
  string error_log[$];
  int frames_checked;
  int words_checked;
  int latency;
  longint latency_checked;
  bit enabled = 1;

  // events left uncompared, by period start, and the cycles of their frame slots
  longint tolerated_first[$];
  longint tolerated_last[$];
  longint quiet_from[$];
  longint quiet_to[$];
  int frames_tolerated;

  function new(bht_model model);
    this.model = model;
    latency = model.latency();
  endfunction

  function void fail(string message);
    errors++;
    if (error_log.size() < 40) error_log.push_back(message);
  endfunction

  function void tolerate(longint first, longint last, longint from, longint to);
    tolerated_first.push_back(first);
    tolerated_last.push_back(last);
    quiet_from.push_back(from);
    quiet_to.push_back(to);
    foreach (pending[l]) begin
      bht_out_frame kept[$];
      foreach (pending[l][i]) begin
        if (t0_tolerated(pending[l][i].t0)) frames_tolerated++;
        else kept.push_back(pending[l][i]);
      end
      pending[l] = kept;
    end
  endfunction

  function bit t0_tolerated(longint t0);
    foreach (tolerated_first[i]) if (t0 >= tolerated_first[i] && t0 <= tolerated_last[i]) return 1;
    return 0;
  endfunction

  function bit cycle_quiet(longint cycle);
    foreach (quiet_from[i]) if (cycle >= quiet_from[i] && cycle <= quiet_to[i]) return 1;
    return 0;
  endfunction

  function void collect(longint cycle);
    bht_out_frame frame;
    while (model.pop_frame(
        frame
    )) begin
      if (frame == null) break;
      if (frame.start_cycle < cycle + 1)
        fail($sformatf(
             "model frame for link %0d at cycle %0d came at cycle %0d",
             frame.link,
             frame.start_cycle,
             cycle
             ));
      if (frame.link < 0 || frame.link >= NumOutLinks) begin
        fail($sformatf("model frame for link %0d", frame.link));
        continue;
      end
      if (t0_tolerated(frame.t0)) begin
        frames_tolerated++;
        continue;
      end
      pending[frame.link].push_back(frame);
    end
  endfunction

  function void compare(longint cycle, bit [NumOutLinks-1:0] valid, bit [NumOutLinks-1:0] ctrl,
                        word_t data[NumOutLinks]);
    if (!enabled) return;
    for (int l = 0; l < NumOutLinks; l++) begin
      bht_out_frame frame = null;
      int offset;
      while (pending[l].size() > 0 &&
             pending[l][0].start_cycle + pending[l][0].words <= cycle) begin
        frame = pending[l].pop_front();
        frames_checked++;
        if (frame.words == OutFrameWords) begin
          latency_checked++;
          if (frame.start_cycle + OutFrameWords - 1 - frame.t0 != latency)
            fail($sformatf(
                 "model frame of event %0d has latency %0d",
                 frame.event_id,
                 frame.start_cycle + OutFrameWords - 1 - frame.t0
                 ));
        end
      end
      frame = null;
      if (pending[l].size() > 0 && pending[l][0].start_cycle <= cycle) frame = pending[l][0];
      if (frame == null) begin
        if (valid[l] && !cycle_quiet(cycle))
          fail($sformatf(
               "cycle %0d link %0d unexpected word %h ctrl %0d", cycle, l, data[l], ctrl[l]));
        continue;
      end
      offset = int'(cycle - frame.start_cycle);
      words_checked++;
      if (!valid[l]) begin
        fail($sformatf(
             "cycle %0d link %0d event %0d word %0d missing", cycle, l, frame.event_id, offset));
      end else if (ctrl[l] != (offset == 0 || offset == OutFrameWords - 1) || data[l] != frame.data[offset]) begin
        fail($sformatf(
             "cycle %0d link %0d event %0d word %0d: seen ctrl %0d %h, expected %h",
             cycle,
             l,
             frame.event_id,
             offset,
             ctrl[l],
             data[l],
             frame.data[offset]
             ));
      end
    end
  endfunction

  // the model's words of the cycle, for runs without the design
  function void expected(longint cycle, output bit [NumOutLinks-1:0] valid,
                         output bit [NumOutLinks-1:0] ctrl, output word_t data[NumOutLinks]);
    for (int l = 0; l < NumOutLinks; l++) begin
      valid[l] = 0;
      ctrl[l]  = 0;
      data[l]  = '0;
      foreach (pending[l][i]) begin
        bht_out_frame frame = pending[l][i];
        if (frame.start_cycle <= cycle && cycle < frame.start_cycle + frame.words) begin
          int offset = int'(cycle - frame.start_cycle);
          valid[l] = 1;
          ctrl[l]  = (offset == 0 || offset == OutFrameWords - 1);
          data[l]  = frame.data[offset];
        end
      end
    end
  endfunction

  function int outstanding();
    int n = 0;
    foreach (pending[l]) n += pending[l].size();
    return n;
  endfunction
endclass
