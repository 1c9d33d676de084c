typedef enum int {
  FaultNone,
  FaultCrc,
  FaultMissing,
  FaultShift,
  FaultMisaligned,
  FaultLinkId,
  FaultTimeout,
  FaultFramingCtrl,
  FaultFramingTrailer
} fault_e;

class bht_fault;
  fault_e kind;
  int link;
  int word;
  int amount;

  function new(fault_e kind = FaultNone, int link = 0, int word = 0, int amount = 0);
    this.kind   = kind;
    this.link   = link;
    this.word   = word;
    this.amount = amount;
  endfunction
endclass

typedef struct {
  longint cycle;
  bit ctrl;
  word_t data;
} link_item_t;

// the serializers of all input links behind the word interface
class bht_link_phy;
  link_item_t queue[NumLinks][$];
  int skew[NumLinks];
  int cut_words;
  longint last_cycle;

  function void put(int link, longint cycle, bit ctrl, word_t data);
    queue[link].push_back('{cycle: cycle, ctrl: ctrl, data: data});
    if (cycle > last_cycle) last_cycle = cycle;
  endfunction

  // a frame sent earlier than the previous frame's tail cuts that tail
  function void cut(int link, longint cycle);
    while (queue[link].size() > 0 && queue[link][$].cycle >= cycle - 1) begin
      void'(queue[link].pop_back());
      cut_words++;
    end
  endfunction

  function word_t header_word(int link, bit [15:0] id);
    word_t value = '0;
    value[63:60] = 4'hA;
    value[59:53] = 7'($urandom);
    value[52:48] = 5'(link);
    value[47:16] = $urandom;
    value[15:0]  = id;
    return value;
  endfunction

  function word_t trailer_word(bit [31:0] crc);
    word_t value = '0;
    value[63:60] = 4'hC;
    value[59:32] = 28'($urandom);
    value[31:0]  = crc;
    return value;
  endfunction

  function void send_frame(int link, longint start, bht_event ev, bht_fault fault);
    word_t words[FrameWords];
    bit ctrl[FrameWords];
    longint cycle[FrameWords];
    bit [31:0] crc = 32'hFFFF_FFFF;
    bit [15:0] id = ev.id;
    int header_link = link;
    if (fault == null) fault = new();
    if (fault.kind == FaultMissing) return;
    if (fault.kind == FaultMisaligned) id = ev.id + 16'(fault.amount == 0 ? 1 : fault.amount);
    if (fault.kind == FaultLinkId) header_link = (link + 1 + fault.amount) % 32;
    words[0] = header_word(header_link, id);
    ctrl[0]  = 1'b1;
    for (int k = 1; k <= StubsPerFrame; k++) begin
      words[k] = ev.slot_word(link, k - 1);
      ctrl[k]  = 1'b0;
    end
    if (fault.kind == FaultFramingCtrl) begin
      words[fault.word] = header_word(link, ev.id + 1);
      ctrl[fault.word]  = 1'b1;
    end
    for (int k = 0; k <= StubsPerFrame; k++) crc = tb_crc_word(crc, words[k]);
    words[FrameWords-1] = trailer_word(crc);
    ctrl[FrameWords-1]  = 1'b1;
    if (fault.kind == FaultCrc) words[FrameWords-1][fault.amount%32] ^= 1'b1;
    if (fault.kind == FaultFramingTrailer) ctrl[FrameWords-1] = 1'b0;
    for (int k = 0; k < FrameWords; k++) begin
      cycle[k] = start + skew[link] + 2 * k;
      if (fault.kind == FaultShift) cycle[k] += fault.amount;
      if (fault.kind == FaultTimeout && k >= fault.word) cycle[k] += fault.amount;
    end
    cut(link, cycle[0]);
    for (int k = 0; k < FrameWords; k++) put(link, cycle[k], ctrl[k], words[k]);
  endfunction

  function void send_event(longint start, bht_event ev, bht_fault faults[$]);
    for (int l = 0; l < NumLinks; l++) begin
      bht_fault fault = null;
      foreach (faults[i]) if (faults[i].link == l) fault = faults[i];
      send_frame(l, start, ev, fault);
    end
  endfunction

  function void drive(longint cycle, output bit [NumLinks-1:0] valid,
                      output bit [NumLinks-1:0] ctrl, output word_t data[NumLinks]);
    for (int l = 0; l < NumLinks; l++) begin
      valid[l] = 1'b0;
      ctrl[l]  = 1'($urandom);
      data[l]  = {$urandom, $urandom};
      while (queue[l].size() > 0 && queue[l][0].cycle < cycle) begin
        $error("link %0d word for cycle %0d queued too late", l, queue[l][0].cycle);
        void'(queue[l].pop_front());
      end
      if (queue[l].size() > 0 && queue[l][0].cycle == cycle) begin
        valid[l] = 1'b1;
        ctrl[l]  = queue[l][0].ctrl;
        data[l]  = queue[l][0].data;
        void'(queue[l].pop_front());
      end
    end
  endfunction

  function bit idle();
    foreach (queue[l]) if (queue[l].size() > 0) return 0;
    return 1;
  endfunction

  function void flush();
    foreach (queue[l]) queue[l].delete();
  endfunction
endclass
