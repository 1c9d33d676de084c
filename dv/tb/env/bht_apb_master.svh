class bht_apb_item;
  bit write;
  bit [15:0] addr;
  bit [31:0] wdata;
  bit [3:0] strb = 4'hF;
  bit [2:0] prot;
  int gap;  // idle cycles before the setup phase
  bit [31:0] rdata;
  bit slverr;
  bit done;
  longint start_cycle;
  longint done_cycle;
  int wait_states;
  bit predicted;
  bit [31:0] expected_rdata;
  bit expected_slverr;
  bit exact;
  bit slverr_known = 1;
  bit begun;
  longint first_access;
  bit table_access;
  longint table_cycle;
  bit dropped;
endclass

class bht_apb_master;
  typedef enum int {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } state_e;

  bht_apb_item requests[$];
  bht_apb_item current;
  state_e state = ApbIdle;
  int idle_cycles;
  int completed;

  // apb outputs of the cycle
  bit psel;
  bit penable;
  bit pwrite;
  bit [15:0] paddr;
  bit [31:0] pwdata;
  bit [3:0] pstrb;
  bit [2:0] pprot;

  function void post(bht_apb_item item);
    requests.push_back(item);
  endfunction

  function void start_next(longint cycle);
    if (requests.size() > 0 && idle_cycles >= requests[0].gap) begin
      current = requests.pop_front();
      current.start_cycle = cycle;
      state = ApbSetup;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = current.write;
      paddr = current.addr;
      pwdata = current.write ? current.wdata : $urandom;
      pstrb = current.strb;
      pprot = current.prot;
    end else begin
      current = null;
      state = ApbIdle;
      psel = 1'b0;
      penable = 1'b0;
      paddr = 16'($urandom);
      pwdata = $urandom;
      pwrite = 1'($urandom);
      pstrb = 4'($urandom);
      idle_cycles++;
    end
  endfunction

  // drive the cycle's signals
  function void step(longint cycle);
    case (state)
      ApbIdle: start_next(cycle);
      ApbSetup: begin
        penable = 1'b1;
        state   = ApbAccess;
      end
      default: ;
    endcase
  endfunction

  // sampled at the end of the cycle, returns the completed item
  function bht_apb_item sample (longint cycle, bit pready, bit [31:0] prdata, bit pslverr);
    bht_apb_item item = null;
    if (state == ApbAccess) begin
      if (pready) begin
        item = current;
        item.rdata = prdata;
        item.slverr = pslverr;
        item.done_cycle = cycle;
        completed++;
        idle_cycles = 0;
        state = ApbIdle;
      end else begin
        current.wait_states++;
      end
    end
    return item;
  endfunction

  function void clear();
    requests.delete();
  endfunction

  // a master reset with the block abandons its transfer, returns the transfer or null
  function bht_apb_item drop();
    bht_apb_item item = current;
    if (state == ApbIdle) return null;
    current = null;
    state = ApbIdle;
    psel = 1'b0;
    penable = 1'b0;
    return item;
  endfunction
endclass
