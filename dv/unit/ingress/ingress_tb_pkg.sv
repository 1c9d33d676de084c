package ingress_tb_pkg;
  import bht_pkg::*;

  localparam int Links = NumLinks;
  localparam int Pairs = NumPairs;
  localparam int Stubs = StubsPerFrame;
  localparam int Words = FrameWords;
  localparam int Skew = SkewBudget;
  localparam int Len = Period;
  localparam int LaneOffset = OfsLaneFirst;
  localparam int DescOffset = OfsDesc;

  // bit-serial crc, most significant bit first
  function automatic bit [31:0] crc_serial(bit [31:0] crc, bit [63:0] word, int bits = 64);
    bit feedback;
    for (int i = bits - 1; i >= 0; i--) begin
      feedback = crc[31] ^ word[i];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc ^= 32'h04C1_1DB7;
    end
    return crc;
  endfunction

  typedef struct packed {
    bit ctrl;
    bit [63:0] data;
  } link_word_t;

  // one transmitted frame, with its faults
  class frame_spec;
    int link;
    longint header_time;
    bit [15:0] event_id;
    bit [4:0] link_id;
    bit [63:0] stub[Stubs];
    int cut_at = -1;
    int gap_at = -1;
    int gap_len = 0;
    int ctrl_slot = -1;
    int header_slot = -1;
    bit stub_in_trailer = 0;
    bit bad_crc = 0;
    int flip_slot = -1;
    int early_word = -1;
    int extra_after = -1;

    function new(int link, longint header_time, bit [15:0] event_id);
      this.link = link;
      this.header_time = header_time;
      this.event_id = event_id;
      this.link_id = 5'(link);
      for (int k = 0; k < Stubs; k++) begin
        stub[k] = {$urandom, $urandom};
        stub[k][63] = ($urandom_range(3) != 0);
      end
    endfunction

    function bit [63:0] header_word();
      bit [63:0] word;
      word = {$urandom, $urandom};
      word[63:60] = 4'hA;
      word[52:48] = link_id;
      word[15:0] = event_id;
      return word;
    endfunction
  endclass

  // all input links, as words scheduled by cycle
  class link_source;
    link_word_t sched[longint];
    frame_spec frames[$];

    function longint key(int link, longint cycle);
      return cycle * 32 + link;
    endfunction

    function void put(int link, longint cycle, bit ctrl, bit [63:0] data);
      if (sched.exists(key(link, cycle))) begin
        $fatal(1, "stimulus collision on link %0d at cycle %0d", link, cycle);
      end
      sched[key(link, cycle)] = '{ctrl: ctrl, data: data};
    endfunction

    function void render(frame_spec f);
      bit [31:0] crc;
      bit [63:0] word;
      bit ctrl;
      longint cycle;
      crc = 32'hFFFF_FFFF;
      for (int k = 0; k < Words; k++) begin
        if (k == 0) begin
          word = f.header_word();
          ctrl = 1'b1;
          crc  = crc_serial(crc, word);
        end else if (k <= Stubs) begin
          word = f.stub[k-1];
          ctrl = 1'b0;
          crc  = crc_serial(crc, word);
          if (f.flip_slot == k) word[5] = ~word[5];
          if (f.ctrl_slot == k) begin
            ctrl = 1'b1;
            word[63:60] = ($urandom_range(1) != 0) ? 4'hA : 4'h5;
          end
          if (f.header_slot == k) begin
            ctrl = 1'b1;
            word = f.header_word();
          end
        end else begin
          word = {$urandom, $urandom};
          word[63:60] = 4'hC;
          word[31:0] = f.bad_crc ? crc ^ 32'h0000_0100 : crc;
          ctrl = !f.stub_in_trailer;
        end
        if (f.cut_at >= 0 && k >= f.cut_at) break;
        cycle = f.header_time + 2 * k;
        if (f.gap_at >= 0 && k >= f.gap_at) cycle += f.gap_len;
        if (f.early_word == k) cycle -= 1;
        put(f.link, cycle, ctrl, word);
        if (f.extra_after == k) put(f.link, cycle + 1, $urandom_range(1), {$urandom, $urandom});
      end
    endfunction

    function void add(frame_spec f);
      frames.push_back(f);
      render(f);
    endfunction

    function bit get(int link, longint cycle, output link_word_t word);
      if (sched.exists(key(link, cycle))) begin
        word = sched[key(link, cycle)];
        return 1'b1;
      end
      word = '{ctrl: $urandom_range(1), data: {$urandom, $urandom}};
      return 1'b0;
    endfunction
  endclass

  // reference model of the ingress, from the interface specification
  class m_frame;
    longint t0;
    bit [63:0] word[Words];
    bit ctrl[Words];
    bit present[Words];
    int count;
    int fault_at = -1;
    bit done;
  endclass

  class m_event;
    longint t0;
    bit [Links-1:0] enable;
    m_frame frame[Links];
    link_status_e status[Links];
    bit [15:0] event_id;
    bit resync;
  endclass

  typedef struct packed {
    bit valid;
    bit [4:0] link;
    bit [63:0] word;
  } exp_lane_t;

  class ingress_model;
    bit in_reset = 1'b1;
    longint ready_from;
    bit locked;
    longint locked_from;
    longint lock_cycle;
    bit first;
    bit [15:0] last_id;
    bit [Links-1:0] header_log[longint];
    bit valid_prev[Links];
    m_frame current[Links];
    m_event events[$];
    m_event finished[$];
    longint flush_at = -1;
    int locks;

    exp_lane_t exp_lane[longint];
    bit exp_start[longint];
    bit exp_flush[longint];
    bit exp_locked[longint];
    bit exp_lock[longint];
    event_desc_t exp_desc[longint];
    align_count_t exp_count[longint];

    function void clear_state();
      locked = 1'b0;
      header_log.delete();
      foreach (current[link]) current[link] = null;
      events.delete();
      flush_at = -1;
    endfunction

    function void drop_from(longint cycle);
      foreach (exp_lane[key]) if (key / 16 >= cycle) exp_lane.delete(key);
      foreach (exp_desc[c]) if (c >= cycle) exp_desc.delete(c);
      foreach (exp_count[c]) if (c >= cycle) exp_count.delete(c);
      foreach (exp_lock[c]) if (c >= cycle) exp_lock.delete(c);
    endfunction

    function int window_count(longint c);
      bit [Links-1:0] span;
      span = '0;
      for (longint x = c; x <= c + Skew; x++) begin
        if (header_log.exists(x)) span |= header_log[x];
      end
      return $countones(span);
    endfunction

    function bit has_header(longint c);
      return header_log.exists(c) && header_log[c] != '0;
    endfunction

    function void lock_rule(longint t, bit [Links-1:0] enable);
      longint c;
      int w;
      c = t - 2 * Skew;
      if (c < ready_from + Skew || !has_header(c)) return;
      w = window_count(c);
      if (2 * w <= $countones(enable)) return;
      // earlier windows since the timer was released, the ignored cycles included
      for (longint x = c - Skew; x < c; x++) begin
        if (x >= ready_from && has_header(x) && window_count(x) >= w) return;
      end
      for (longint x = c + 1; x <= c + Skew; x++) begin
        if (has_header(x) && window_count(x) > w) return;
      end
      locked = 1'b1;
      locked_from = t + 1;
      lock_cycle = c;
      first = 1'b1;
      exp_lock[t+1] = 1'b1;
      locks++;
    endfunction

    function void arrive(int link, longint t, bit ctrl, bit [63:0] data);
      m_frame frame;
      int k;
      frame = current[link];
      if (frame == null) begin
        if (!(ctrl && data[63:60] == 4'hA)) return;
        foreach (events[i]) begin
          if (t >= events[i].t0 && t <= events[i].t0 + Skew && events[i].enable[link] &&
              events[i].frame[link] == null) begin
            frame = new();
            frame.t0 = events[i].t0;
            frame.word[0] = data;
            frame.ctrl[0] = 1'b1;
            frame.present[0] = 1'b1;
            frame.count = 1;
            events[i].frame[link] = frame;
            current[link] = frame;
          end
        end
        return;
      end
      k = frame.count;
      frame.word[k] = data;
      frame.ctrl[k] = ctrl;
      frame.present[k] = 1'b1;
      if (k <= Stubs) begin
        if (ctrl) begin
          frame.fault_at = k;
          current[link]  = null;
        end else begin
          frame.count++;
        end
      end else begin
        if (!(ctrl && data[63:60] == 4'hC)) frame.fault_at = k;
        current[link] = null;
      end
    endfunction

    function void end_frame(int link, m_frame frame);
      frame.done = 1'b1;
      if (current[link] == frame) current[link] = null;
    endfunction

    function void header_read(m_event e);
      bit [15:0] votes[$];
      int lowest;
      int count;
      bit found;
      bit [15:0] majority;
      lowest = -1;
      for (int link = 0; link < Links; link++) begin
        if (!e.enable[link]) e.status[link] = LinkDisabled;
        else if (e.frame[link] == null) e.status[link] = LinkMissing;
        else begin
          e.status[link] = LinkGood;
          if (e.frame[link].word[0][52:48] == 5'(link)) begin
            votes.push_back(e.frame[link].word[0][15:0]);
            if (lowest < 0) lowest = link;
          end
        end
      end
      found = 1'b0;
      foreach (votes[i]) begin
        count = 0;
        foreach (votes[j]) if (votes[j] == votes[i]) count++;
        if (2 * count > votes.size()) begin
          found = 1'b1;
          majority = votes[i];
        end
      end
      e.resync = 1'b0;
      if (found) begin
        e.event_id = majority;
        e.resync   = !first && majority != last_id + 16'd1;
      end else if (first) begin
        e.event_id = (lowest >= 0) ? e.frame[lowest].word[0][15:0] : 16'd0;
      end else begin
        e.event_id = last_id + 16'd1;
      end
      first   = 1'b0;
      last_id = e.event_id;
      for (int link = 0; link < Links; link++) begin
        if (e.frame[link] != null && e.enable[link] &&
            (e.frame[link].word[0][52:48] != 5'(link) ||
             e.frame[link].word[0][15:0] != e.event_id)) begin
          e.status[link] = LinkMisaligned;
          end_frame(link, e.frame[link]);
        end
      end
    endfunction

    function void stub_read(m_event e, longint t, int k);
      exp_lane_t lane;
      m_frame frame;
      for (int link = 0; link < Links; link++) begin
        lane  = '{valid: 1'b0, link: 5'(link), word: '0};
        frame = e.frame[link];
        if (frame != null && !frame.done) begin
          if (!frame.present[k]) begin
            e.status[link] = LinkTimeout;
            end_frame(link, frame);
          end else if (frame.fault_at == k) begin
            e.status[link] = LinkFraming;
            end_frame(link, frame);
          end else begin
            lane.valid = frame.word[k][63];
            lane.word  = frame.word[k];
          end
        end
        exp_lane[(t+6+(link%2))*16+link/2] = lane;
      end
    endfunction

    function void trailer_read(m_event e);
      m_frame frame;
      bit [31:0] crc;
      event_desc_t desc;
      align_count_t count;
      for (int link = 0; link < Links; link++) begin
        frame = e.frame[link];
        if (frame == null || frame.done) continue;
        if (!frame.present[Words-1]) begin
          e.status[link] = LinkTimeout;
        end else if (frame.fault_at == Words - 1) begin
          e.status[link] = LinkFraming;
        end else begin
          crc = 32'hFFFF_FFFF;
          for (int k = 0; k < Words - 1; k++) crc = crc_serial(crc, frame.word[k]);
          if (crc != frame.word[Words-1][31:0]) e.status[link] = LinkCrcError;
        end
        end_frame(link, frame);
      end
      desc.event_id = e.event_id;
      desc.resync = e.resync;
      count = '0;
      count.event_done = 1'b1;
      count.resync = e.resync;
      for (int link = 0; link < Links; link++) begin
        desc.link_status[link] = e.status[link];
        if (e.status[link] != LinkGood && e.status[link] != LinkDisabled) begin
          count.link_error[link][int'(e.status[link])-1] = 1'b1;
        end
      end
      exp_desc[e.t0+DescOffset]  = desc;
      exp_count[e.t0+DescOffset] = count;
      finished.push_back(e);
    endfunction

    function void step(longint t, bit rst_n, bit [Links-1:0] valid, bit [Links-1:0] ctrl,
                       bit [Links-1:0][63:0] data, bit [Links-1:0] enable, bit relock);
      bit [Links-1:0] taken;
      bit [Links-1:0] headers;
      m_event e;
      longint d;
      if (!rst_n) begin
        clear_state();
        drop_from(t);
        in_reset = 1'b1;
        foreach (valid_prev[link]) valid_prev[link] = 1'b0;
        return;
      end
      if (in_reset) begin
        in_reset   = 1'b0;
        ready_from = t;
      end
      exp_locked[t] = locked && t >= locked_from;

      for (int link = 0; link < Links; link++) begin
        taken[link] = valid[link] && !valid_prev[link];
        valid_prev[link] = valid[link];
        headers[link] = taken[link] && ctrl[link] && data[link][63:60] == 4'hA && enable[link];
      end

      // period start
      if (locked && t >= locked_from && t > lock_cycle && (t - lock_cycle) % Len == 0) begin
        exp_start[t] = 1'b1;
        e = new();
        e.t0 = t;
        e.enable = enable;
        events.push_back(e);
      end

      for (int link = 0; link < Links; link++) begin
        if (taken[link]) arrive(link, t, ctrl[link], data[link]);
      end

      // read times
      foreach (events[i]) begin
        d = t - events[i].t0 - Skew;
        if (d >= 0 && d % 2 == 0 && d / 2 < Words) begin
          if (d == 0) header_read(events[i]);
          else if (d / 2 <= Stubs) stub_read(events[i], t, int'(d / 2));
          else trailer_read(events[i]);
        end
      end
      while (events.size() > 0 && t >= events[0].t0 + Skew + 2 * (Words - 1)) begin
        void'(events.pop_front());
      end

      if (!locked) begin
        if (headers != '0) header_log[t] = headers;
        lock_rule(t, enable);
      end

      if (flush_at == t) begin
        clear_state();
        drop_from(t + 1);
        ready_from = t + 1;
      end
      if (relock) begin
        flush_at = t + 1;
        exp_flush[t+1] = 1'b1;
      end
    endfunction

    function m_event find(longint t0);
      foreach (finished[i]) if (finished[i].t0 == t0) return finished[i];
      return null;
    endfunction
  endclass

endpackage
