package dist_tb_pkg;
  import bht_pkg::*;

  localparam int unsigned FillDelay = OfsFill - OfsDistIn;
  localparam int MaxPhi = (1 << PhiWidth) - 1;
  localparam int MinZ = -(1 << (ZWidth - 1));
  localparam int MaxZ = (1 << (ZWidth - 1)) - 1;

  typedef struct {
    int event_number;
    int stub_cycle;
    int lane;
    sector_stub_t stub;
  } copy_t;

  function automatic int pick(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic int clip(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // one event as it reaches the distributor
  class dist_event;
    int number;
    longint start;
    cfg_t cfg;
    geom_stub_t stubs[StubCycles][NumPairs];
    bit cancelled;

    function new(int event_number);
      number = event_number;
      cfg = CfgReset;
      cancelled = 1'b0;
      for (int cycle = 0; cycle < StubCycles; cycle++) begin
        for (int lane = 0; lane < NumPairs; lane++) begin
          stubs[cycle][lane] = '0;
        end
      end
    endfunction

    function int count_stubs();
      int total = 0;
      foreach (stubs[cycle, lane]) total += int'(stubs[cycle][lane].valid);
      return total;
    endfunction
  endclass

  // membership, local frame, truncation and pop order from the specification
  class dist_model;
    copy_t pending[NumSectors][$];
    int accepted[int][NumSectors];
    int truncated[int][NumSectors];
    int offered[int][NumSectors];

    static function int eta_boundary(cfg_t cfg, int index);
      return int'($signed(cfg.eta_boundary[index-1]));
    endfunction

    static function bit [NumSectors-1:0] sectors_of(cfg_t cfg, geom_stub_t stub);
      bit [NumSectors-1:0] mask;
      bit [NumPhiSectors-1:0] phi_in;
      bit [NumEtaSectors-1:0] eta_in;
      longint z512;
      longint radius;
      longint margin;
      int phi;
      int boundary;
      int phi_margin;

      phi = int'(stub.phi);
      boundary = int'(cfg.phi_boundary);
      phi_margin = int'(cfg.phi_margin);
      phi_in[0] = phi < boundary + phi_margin;
      phi_in[1] = phi >= boundary - phi_margin;

      z512 = 512 * longint'(stub.z);
      radius = longint'(stub.radius);
      margin = longint'(cfg.eta_margin);
      for (int eta = 0; eta < NumEtaSectors; eta++) begin
        bit lower_ok;
        bit upper_ok;
        lower_ok = (eta == 0) || z512 >= (longint'(eta_boundary(cfg, eta)) - margin) * radius;
        upper_ok = (eta == NumEtaSectors - 1) ||
            z512 < (longint'(eta_boundary(cfg, eta + 1)) + margin) * radius;
        eta_in[eta] = lower_ok && upper_ok;
      end

      mask = '0;
      if (stub.valid) begin
        for (int eta = 0; eta < NumEtaSectors; eta++) begin
          for (int p = 0; p < NumPhiSectors; p++) begin
            mask[2*eta+p] = eta_in[eta] && phi_in[p];
          end
        end
      end
      return mask;
    endfunction

    static function sector_stub_t local_copy(cfg_t cfg, geom_stub_t stub, int sector);
      sector_stub_t copy;
      int phi_local;
      phi_local = int'(stub.phi) - int'(cfg.phi_origin[sector%2]);
      copy.valid = 1'b1;
      copy.link = stub.link;
      copy.index = stub.index;
      copy.layer = stub.layer;
      copy.radius = stub.radius;
      copy.phi = LocalPhiWidth'(phi_local);
      copy.z = stub.z;
      copy.col_lo = stub.col_lo;
      copy.col_hi = stub.col_hi;
      return copy;
    endfunction

    // intake order: stub cycle, then lane
    function void add_event(dist_event ev);
      for (int sector = 0; sector < NumSectors; sector++) begin
        accepted[ev.number][sector]  = 0;
        truncated[ev.number][sector] = 0;
        offered[ev.number][sector]   = 0;
      end
      for (int cycle = 0; cycle < StubCycles; cycle++) begin
        for (int lane = 0; lane < NumPairs; lane++) begin
          bit [NumSectors-1:0] mask;
          mask = sectors_of(ev.cfg, ev.stubs[cycle][lane]);
          for (int sector = 0; sector < NumSectors; sector++) begin
            if (mask[sector]) begin
              offered[ev.number][sector]++;
              if (accepted[ev.number][sector] < SectorCap) begin
                copy_t copy;
                copy.event_number = ev.number;
                copy.stub_cycle = cycle;
                copy.lane = lane;
                copy.stub = local_copy(ev.cfg, ev.stubs[cycle][lane], sector);
                pending[sector].push_back(copy);
                accepted[ev.number][sector]++;
              end else begin
                truncated[ev.number][sector]++;
              end
            end
          end
        end
      end
    endfunction

    function void cancel(int number);
      for (int sector = 0; sector < NumSectors; sector++) begin
        copy_t kept[$];
        foreach (pending[sector][i]) begin
          if (pending[sector][i].event_number != number) kept.push_back(pending[sector][i]);
        end
        pending[sector] = kept;
      end
    endfunction
  endclass

  // stub source
  class dist_stub_source;

    static function geom_stub_t random_payload();
      geom_stub_t stub;
      int col_a;
      int col_b;
      stub.valid = 1'b1;
      stub.link = LinkIdWidth'(pick(0, NumLinks - 1));
      stub.index = SlotIndexWidth'(pick(0, StubsPerFrame - 1));
      stub.layer = 3'(pick(0, NumLayers - 1));
      stub.radius = RadiusWidth'(pick(1, (1 << RadiusWidth) - 1));
      stub.phi = PhiWidth'(pick(0, MaxPhi));
      stub.z = ZWidth'(pick(MinZ, MaxZ));
      col_a = pick(0, NumCols - 1);
      col_b = pick(0, NumCols - 1);
      stub.col_lo = ColWidth'((col_a < col_b) ? col_a : col_b);
      stub.col_hi = ColWidth'((col_a < col_b) ? col_b : col_a);
      return stub;
    endfunction

    // z for a given 512 z / r ratio
    static function int z_for_ratio(int ratio, int radius);
      return clip(int'((longint'(ratio) * radius) / 512) + pick(-1, 1), MinZ, MaxZ);
    endfunction

    // uniform, close to a phi or eta boundary, or exactly on one
    static function geom_stub_t random_stub(cfg_t cfg);
      geom_stub_t stub;
      int margin;
      int bound;
      stub = random_payload();
      case ($urandom_range(
          0, 5
      ))
        0, 1: begin
          margin   = int'(cfg.phi_margin) + 16;
          stub.phi = PhiWidth'(clip(int'(cfg.phi_boundary) + pick(-margin, margin), 0, MaxPhi));
        end
        2: begin
          margin   = ($urandom_range(0, 1) == 0) ? int'(cfg.phi_margin) : -int'(cfg.phi_margin);
          stub.phi = PhiWidth'(clip(int'(cfg.phi_boundary) + margin + pick(-1, 1), 0, MaxPhi));
        end
        default: begin
        end
      endcase
      bound = pick(1, NumEtaSectors - 1);
      case ($urandom_range(
          0, 5
      ))
        0, 1: begin
          margin = int'(cfg.eta_margin) + 16;
          stub.z = ZWidth'(z_for_ratio(dist_model::eta_boundary(cfg, bound) + pick(-margin, margin),
                                       int'(stub.radius)));
        end
        2: begin
          // a radius of 512 puts 512 z right on the boundary product
          margin = ($urandom_range(0, 1) == 0) ? int'(cfg.eta_margin) : -int'(cfg.eta_margin);
          stub.radius = RadiusWidth'(512);
          stub.z = ZWidth
              '(clip(dist_model::eta_boundary(cfg, bound) + margin + pick(-1, 1), MinZ, MaxZ));
        end
        3, 4: stub.z = ZWidth'(z_for_ratio(pick(-2000, 2000), int'(stub.radius)));
        default: begin
        end
      endcase
      return stub;
    endfunction

    static function cfg_t random_cfg();
      cfg_t cfg;
      cfg = CfgReset;
      case ($urandom_range(
          0, 9
      ))
        0: begin
        end
        1: begin
          // any field values, sectors may overlap widely
          cfg.phi_boundary = PhiWidth'($urandom);
          cfg.phi_margin   = 12'($urandom);
          cfg.phi_origin   = {PhiWidth'($urandom), PhiWidth'($urandom)};
          cfg.eta_boundary = {12'($urandom), 12'($urandom), 12'($urandom)};
          cfg.eta_margin   = 12'($urandom);
        end
        default: begin
          int t1;
          int t2;
          int t3;
          cfg.phi_boundary = PhiWidth'(pick(1000, 15000));
          cfg.phi_margin = 12'(pick(0, 1200));
          cfg.phi_origin = {PhiWidth'(pick(0, MaxPhi)), PhiWidth'(pick(0, MaxPhi))};
          t1 = pick(-1500, -100);
          t2 = pick(t1 + 50, t1 + 1200);
          t3 = clip(pick(t2 + 50, t2 + 1200), t2, 2047);
          cfg.eta_boundary = {12'(t3), 12'(t2), 12'(t1)};
          cfg.eta_margin = 12'(pick(0, 200));
        end
      endcase
      cfg.bend_tol = 8'($urandom);
      cfg.k_field  = KWidth'($urandom);
      return cfg;
    endfunction

    // a stub whose copies go to exactly the sectors of target, if one is found
    static function bit find_stub(cfg_t cfg, bit [NumSectors-1:0] target, int attempts,
                                  output geom_stub_t stub);
      for (int attempt = 0; attempt < attempts; attempt++) begin
        stub = random_stub(cfg);
        if (dist_model::sectors_of(cfg, stub) == target) return 1'b1;
      end
      stub = '0;
      return 1'b0;
    endfunction

    static function geom_stub_t stub_for(cfg_t cfg, bit [NumSectors-1:0] target);
      geom_stub_t stub;
      if (!find_stub(cfg, target, 200000, stub))
        $fatal(1, "no stub found for sector mask %b", target);
      return stub;
    endfunction
  endclass

  // checks every cycle of the distributor outputs against the model
  class dist_scoreboard;
    dist_model model;
    dist_event events[$];
    int first_live;
    longint trunc_seen[NumSectors];
    longint trunc_expected[NumSectors];
    int copies_checked;
    int windows_checked;
    int truncations_checked;
    longint flush_cycle;
    // sectors whose copies an upset changes in a window, by event number
    bit [NumSectors-1:0] upset_windows[int];

    function new(dist_model reference);
      model = reference;
      first_live = 0;
      copies_checked = 0;
      windows_checked = 0;
      truncations_checked = 0;
      flush_cycle = -1;
      foreach (trunc_seen[sector]) begin
        trunc_seen[sector] = 0;
        trunc_expected[sector] = 0;
      end
    endfunction

    function void schedule(dist_event ev);
      events.push_back(ev);
      model.add_event(ev);
    endfunction

    function dist_event window_event(longint cycle, output int window_cycle);
      for (int i = first_live; i < events.size(); i++) begin
        dist_event ev = events[i];
        longint opens = ev.start + FillDelay;
        if (!ev.cancelled && cycle >= opens && cycle < opens + Period) begin
          window_cycle = int'(cycle - opens);
          return ev;
        end
      end
      window_cycle = 0;
      return null;
    endfunction

    // events in flight are dropped by a flush
    function void flush(longint cycle);
      flush_cycle = cycle;
      foreach (events[i]) begin
        if (!events[i].cancelled && events[i].start + FillDelay + Period > cycle) begin
          events[i].cancelled = 1'b1;
          model.cancel(events[i].number);
        end
      end
      foreach (trunc_seen[sector]) begin
        trunc_seen[sector] = 0;
        trunc_expected[sector] = 0;
      end
    endfunction

    function void check(longint cycle, logic pop_valid, logic [1:0] pop_index, logic [5:0] pop_addr,
                        sector_stub_t [NumSectors-1:0][1:0] pop_stub,
                        logic [NumSectors-1:0] truncated, logic [NumSectors-1:0][3:0] trunc_count);
      dist_event ev;
      int window_cycle;

      while (first_live < events.size() &&
             events[first_live].start + FillDelay + Period + Period < cycle) begin
        first_live++;
      end

      // the registered pop ports still show the decisions made before a flush
      ev = window_event(cycle, window_cycle);
      if (cycle == flush_cycle) begin
      end else if (ev == null) begin
        if (pop_valid !== 1'b0) $fatal(1, "cycle %0d: pop valid outside a window", cycle);
        for (int sector = 0; sector < NumSectors; sector++) begin
          for (int read = 0; read < 2; read++) begin
            if (pop_stub[sector][read].valid !== 1'b0) begin
              $fatal(1, "cycle %0d: sector %0d pops outside a window", cycle, sector);
            end
          end
        end
      end else begin
        if (pop_valid !== 1'b1 || pop_index !== 2'(ev.number) || pop_addr !== 6'(window_cycle)) begin
          $fatal(1, "cycle %0d: window of event %0d cycle %0d, seen valid %b index %0d addr %0d",
                 cycle, ev.number, window_cycle, pop_valid, pop_index, pop_addr);
        end
        for (int sector = 0; sector < NumSectors; sector++) begin
          check_sector(cycle, ev, window_cycle, sector, pop_stub[sector], truncated[sector]);
        end
      end

      // truncation counts, compared once the event's intake is over
      for (int sector = 0; sector < NumSectors; sector++) begin
        if ($isunknown(trunc_count[sector]))
          $fatal(1, "cycle %0d: unknown truncation count", cycle);
        // the count in the flush cycle still belongs to a dropped event
        if (cycle != flush_cycle) trunc_seen[sector] += longint'(trunc_count[sector]);
      end
      for (int i = first_live; i < events.size(); i++) begin
        if (!events[i].cancelled && events[i].start + Period - 1 == cycle) begin
          for (int sector = 0; sector < NumSectors; sector++) begin
            trunc_expected[sector] += model.truncated[events[i].number][sector];
            if (trunc_seen[sector] != trunc_expected[sector]) begin
              $fatal(1, "event %0d sector %0d: %0d copies truncated in total, expected %0d",
                     events[i].number, sector, trunc_seen[sector], trunc_expected[sector]);
            end
          end
          truncations_checked++;
        end
      end
    endfunction

    // the copies of an upset window are not compared, and those still expected leave at its end
    function void skip_window(dist_event ev, int window_cycle, int sector);
      copy_t kept[$];
      if (window_cycle != Period - 1) return;
      foreach (model.pending[sector][i]) begin
        if (model.pending[sector][i].event_number != ev.number)
          kept.push_back(model.pending[sector][i]);
      end
      model.pending[sector] = kept;
    endfunction

    function void check_sector(longint cycle, dist_event ev, int window_cycle, int sector,
                               sector_stub_t [1:0] pops, logic truncated);
      int due;
      int popped;

      if (upset_windows.exists(ev.number) && upset_windows[ev.number][sector]) begin
        skip_window(ev, window_cycle, sector);
        if (window_cycle == Period - 1 &&
            truncated !== (model.truncated[ev.number][sector] != 0)) begin
          $fatal(1,
                 "event %0d sector %0d: truncation flag %b after an upset, expected %0d truncated",
                 ev.number, sector, truncated, model.truncated[ev.number][sector]);
        end
        return;
      end

      // copies must be poppable LatDistPop cycles after their stub cycle
      due = 0;
      foreach (model.pending[sector][i]) begin
        copy_t copy = model.pending[sector][i];
        if (copy.event_number != ev.number) break;
        if (ev.start + copy.stub_cycle + LatDistPop > cycle) break;
        due++;
      end
      if (due > 2) due = 2;

      popped = 0;
      for (int read = 0; read < 2; read++) begin
        if (pops[read].valid === 1'b1) begin
          copy_t copy;
          if (read == 1 && pops[0].valid !== 1'b1) begin
            $fatal(1, "cycle %0d sector %0d: second read port without the first", cycle, sector);
          end
          if (model.pending[sector].size() == 0) begin
            $fatal(1, "cycle %0d sector %0d: pop with nothing expected", cycle, sector);
          end
          copy = model.pending[sector].pop_front();
          if (copy.event_number != ev.number) begin
            $fatal(1, "cycle %0d sector %0d: window of event %0d pops while event %0d is ahead",
                   cycle, sector, ev.number, copy.event_number);
          end
          if (ev.start + copy.stub_cycle >= cycle) begin
            $fatal(1, "cycle %0d sector %0d: copy popped before it arrived", cycle, sector);
          end
          if (pops[read] !== copy.stub) begin
            $fatal(
                1,
                "cycle %0d sector %0d event %0d: popped %p, expected %p (stub cycle %0d lane %0d)",
                cycle, sector, ev.number, pops[read], copy.stub, copy.stub_cycle, copy.lane);
          end
          popped++;
          copies_checked++;
        end else if (pops[read].valid !== 1'b0) begin
          $fatal(1, "cycle %0d sector %0d: unknown pop valid", cycle, sector);
        end
      end
      if (popped < due) begin
        $fatal(1, "cycle %0d sector %0d event %0d: %0d popped, %0d due", cycle, sector, ev.number,
               popped, due);
      end

      if (window_cycle == Period - 1) begin
        if (model.pending[sector].size() != 0 &&
            model.pending[sector][0].event_number == ev.number) begin
          $fatal(1, "event %0d sector %0d: %0d copies left when the window closed", ev.number,
                 sector, model.pending[sector].size());
        end
        if (truncated !== (model.truncated[ev.number][sector] != 0)) begin
          $fatal(1, "event %0d sector %0d: truncation flag %b, expected %0d truncated", ev.number,
                 sector, truncated, model.truncated[ev.number][sector]);
        end
        if (sector == 0) windows_checked++;
      end
    endfunction
  endclass

endpackage
