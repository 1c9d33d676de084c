// reset from X on the gate-level netlist in Icarus: every control output must be known from the
// first cycle after rst_ni rises to the end of the run
`timescale 1ns / 1ps
module gate_reset_tb;

  // reduced size of rtl/bht_reduced.f
  parameter int StubsPerFrame = 6;
  parameter int SkewBudget = 4;
  parameter int Latency = 166;
  parameter int ResetCycles = 8;
  parameter int IdlePeriods = 3;
  parameter int Events = 12;

  localparam int NumLinks = 18;
  localparam int NumOutLinks = 4;
  localparam int FrameWords = StubsPerFrame + 2;
  localparam int Period = 2 * FrameWords;
  localparam logic [31:0] CrcPoly = 32'h04C1_1DB7;

  // schedule in cycles, the cycle of the first rising edge being 0
  localparam int UnknownCycles = 2;
  localparam int ResetEnd = UnknownCycles + ResetCycles;
  localparam int ApbStart = ResetEnd + SkewBudget + 4;
  localparam int TrafficStart = ResetEnd + IdlePeriods * Period;
  localparam int RunEnd = TrafficStart + (Events + 2) * Period + Latency;

  logic clk;
  logic rst_ni;
  logic [NumLinks-1:0] rx_valid;
  logic [NumLinks-1:0] rx_ctrl;
  logic [NumLinks*64-1:0] rx_data;
  wire [NumOutLinks-1:0] tx_valid;
  wire [NumOutLinks-1:0] tx_ctrl;
  wire [NumOutLinks*64-1:0] tx_data;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;

  int cycle;
  int errors;
  int out_words;
  int out_headers;
  int out_unknown_data;
  int apb_reads;
  int link_word[NumOutLinks];
  int link_frame[NumOutLinks];
  logic [63:0] unknown_bits_header = '0;
  logic [63:0] unknown_bits_track = '0;
  logic [63:0] unknown_bits_trailer = '0;

  bht_top u_dut (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .rx_valid_i(rx_valid),
    .rx_ctrl_i (rx_ctrl),
    .rx_data_i (rx_data),
    .tx_valid_o(tx_valid),
    .tx_ctrl_o (tx_ctrl),
    .tx_data_o (tx_data),
    .PSEL      (psel),
    .PENABLE   (penable),
    .PWRITE    (pwrite),
    .PADDR     (paddr),
    .PWDATA    (pwdata),
    .PSTRB     (pstrb),
    .PPROT     (pprot),
    .PREADY    (pready),
    .PRDATA    (prdata),
    .PSLVERR   (pslverr)
  );

  function automatic logic [31:0] crc_word(logic [31:0] state, logic [63:0] word);
    logic feedback;
    for (int i = 63; i >= 0; i--) begin
      feedback = state[31] ^ word[i];
      state = {state[30:0], 1'b0};
      if (feedback) state = state ^ CrcPoly;
    end
    return state;
  endfunction

  function automatic logic [63:0] header_word(int link, int event_id);
    return {4'hA, 7'd0, 5'(link), 32'd0, 16'(event_id)};
  endfunction

  // header, null stubs and trailer, the same frame on every link but for the link number
  function automatic logic [63:0] frame_word(int link, int event_id, int k);
    logic [31:0] crc;
    if (k == 0) return header_word(link, event_id);
    if (k <= StubsPerFrame) return 64'd0;
    crc = crc_word(32'hFFFF_FFFF, header_word(link, event_id));
    for (int n = 0; n < StubsPerFrame; n++) crc = crc_word(crc, 64'd0);
    return {4'hC, 28'd0, crc};
  endfunction

  // clock from the start, everything else starts unknown
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // link inputs and reset, changed on the falling edge
  always @(negedge clk) begin
    int offset;
    int event_index;
    if (cycle >= UnknownCycles) rst_ni <= 1'b0;
    if (cycle >= ResetEnd) rst_ni <= 1'b1;
    if (cycle >= UnknownCycles + ResetCycles / 2) begin
      rx_valid <= '0;
      rx_ctrl <= '0;
      rx_data <= '0;
    end
    if (cycle >= TrafficStart && cycle < TrafficStart + Events * Period) begin
      offset = (cycle - TrafficStart) % Period;
      event_index = (cycle - TrafficStart) / Period;
      if (offset % 2 == 0) begin
        for (int link = 0; link < NumLinks; link++) begin
          rx_valid[link] <= 1'b1;
          rx_ctrl[link] <= offset == 0 || offset / 2 == FrameWords - 1;
          rx_data[64*link+:64] <= frame_word(link, event_index + 1, offset / 2);
        end
      end
    end
  end

  // apb reads of the identification, build and status registers
  task automatic apb_read(logic [15:0] address);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= address;
    @(negedge clk);
    penable <= 1'b1;
    #4;
    while (pready !== 1'b1 && cycle < RunEnd) begin
      @(negedge clk);
      #4;
    end
    $display("gate reset: cycle %0d read %h: %h, PREADY %b PSLVERR %b", cycle, address, prdata,
             pready, pslverr);
    if (pready === 1'b1) apb_reads++;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    @(negedge clk);
  endtask

  initial begin
    @(negedge clk);
    while (cycle < UnknownCycles + ResetCycles / 2) @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= '0;
    pwdata <= '0;
    pstrb <= '0;
    pprot <= '0;
    while (cycle < ApbStart) @(negedge clk);
    apb_read(16'h0000);
    apb_read(16'h0004);
    apb_read(16'h000C);
  end

  // outputs sampled late in every cycle
  always @(negedge clk) begin
    #4;
    if (cycle >= ResetEnd) begin
      if ((^tx_valid) === 1'bx || (^tx_ctrl) === 1'bx || (^pready) === 1'bx || (^pslverr) === 1'bx) begin
        errors++;
        if (errors <= 10)
          $display("gate reset: cycle %0d unknown control output: valid %b ctrl %b PREADY %b PSLVERR %b",
                   cycle, tx_valid, tx_ctrl, pready, pslverr);
      end
      for (int link = 0; link < NumOutLinks; link++) begin
        if (tx_valid[link] === 1'b1) begin
          logic [63:0] word;
          logic [63:0] unknown;
          word = tx_data[64*link+:64];
          for (int i = 0; i < 64; i++) unknown[i] = word[i] !== 1'b0 && word[i] !== 1'b1;
          out_words++;
          if (tx_ctrl[link] === 1'b1 && word[63:60] === 4'hA) begin
            out_headers++;
            link_frame[link]++;
            link_word[link] = 0;
          end else begin
            link_word[link]++;
          end

          // where unknown data bits sit, by frame and word kind
          if (unknown != '0) begin
            out_unknown_data++;
            if (link_word[link] == 0) unknown_bits_header |= unknown;
            else if (tx_ctrl[link] === 1'b1) unknown_bits_trailer |= unknown;
            else unknown_bits_track |= unknown;
            if (out_unknown_data <= 40)
              $display("gate reset: cycle %0d link %0d frame %0d word %0d unknown bits %h of %h", cycle,
                       link, link_frame[link], link_word[link], unknown, word);
          end
        end
      end
    end
    cycle++;
    if (cycle == RunEnd) begin
      $display("gate reset: %0d cycles after reset, %0d input events, %0d APB reads, %0d output words, %0d output headers, %0d words with unknown data bits",
               RunEnd - ResetEnd, Events, apb_reads, out_words, out_headers, out_unknown_data);
      $display("gate reset: unknown data bits in headers %h, track words %h, trailers %h",
               unknown_bits_header, unknown_bits_track, unknown_bits_trailer);
      if (errors != 0 || apb_reads != 3) $fatal(1, "gate reset: %0d cycles with an unknown control output", errors);
      $display("GATE RESET PASSED");
      $finish;
    end
  end

endmodule
