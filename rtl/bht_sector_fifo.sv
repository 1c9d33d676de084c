module bht_sector_fifo
  import bht_pkg::*;
#(
    parameter int unsigned Depth = SectorFifoDepth,
    parameter int unsigned NumWrite = NumPairs,
    parameter int unsigned NumRead = 2,
    parameter int unsigned Width = 8,
    localparam int unsigned FillWidth = $clog2(Depth + 1),
    localparam int unsigned PopWidth = $clog2(NumRead + 1),
    localparam int unsigned OffsetWidth = $clog2(NumWrite + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    input  logic [ NumWrite-1:0]                  wr_valid_i,
    input  logic [ NumWrite-1:0][      Width-1:0] wr_data_i,
    input  logic [ NumWrite-1:0][OffsetWidth-1:0] wr_offset_i,
    input  logic [ PopWidth-1:0]                  pop_count_i,
    input  logic                                  mark_i,
    input  logic                                  drop_i,
    input  logic                                  keep_i,
    output logic [  NumRead-1:0][      Width-1:0] head_data_o,
    output logic [  NumRead-1:0]                  head_valid_o,
    output logic [FillWidth-1:0]                  fill_o,
    output logic                                  upset_o
);

  // Positions are interleaved over the banks, at least one bank per port, so
  // the writes of a cycle and the reads each fall into different banks and an
  // entry is written through its bank's port alone.
  localparam int unsigned NumBanks = (NumWrite > NumRead) ? NumWrite : NumRead;
  localparam int unsigned NumBankRows = (Depth + NumBanks - 1) / NumBanks;
  localparam int unsigned BankBits = (NumBanks > 1) ? $clog2(NumBanks) : 1;
  localparam int unsigned BankRowBits = (NumBankRows > 1) ? $clog2(NumBankRows) : 1;
  localparam int unsigned StepWidth = $clog2(NumBanks + 1);
  localparam int unsigned NumSlots = NumBanks * NumBankRows;
  localparam int unsigned SlotWidth = $clog2(2 * NumSlots);

  typedef struct packed {
    logic [BankBits-1:0]    bank;
    logic [BankRowBits-1:0] row;
  } position_t;

  function automatic logic [BankRowBits-1:0] next_row(input logic [BankRowBits-1:0] row);
    return (32'(row) == NumBankRows - 1) ? '0 : row + 1'b1;
  endfunction

  // step of up to one position per bank
  function automatic position_t advance(input position_t position,
                                        input logic [StepWidth-1:0] step);
    logic [BankBits:0] bank_sum;
    position_t result;
    bank_sum = (BankBits + 1)'(position.bank) + (BankBits + 1)'(step);
    if (32'(bank_sum) >= NumBanks) begin
      result.bank = BankBits'(32'(bank_sum) - NumBanks);
      result.row  = next_row(position.row);
    end else begin
      result.bank = BankBits'(bank_sum);
      result.row  = position.row;
    end
    return result;
  endfunction

  // entries from one position up to another
  function automatic logic [FillWidth-1:0] distance(input position_t from, input position_t to);
    logic [BankRowBits-1:0] rows;
    logic [  SlotWidth-1:0] span;
    rows = (to.row >= from.row) ? to.row - from.row :
        BankRowBits'(32'(to.row) + NumBankRows - 32'(from.row));
    span = '0;
    for (int row = 0; row < NumBankRows; row++) begin
      if (32'(rows) == row) span = SlotWidth'(row * NumBanks);
    end
    span = span + SlotWidth'(NumSlots) + SlotWidth'(to.bank) - SlotWidth'(from.bank);
    return FillWidth'((32'(span) >= NumSlots) ? span - SlotWidth'(NumSlots) : span);
  endfunction

  // The oldest entries sit in head registers, so that the reader's pop
  // decision starts from flops. Every write also goes into the banks, and the
  // bank read pointer skips the writes that were copied straight into a head
  // register while the banks held too few entries. An entry can therefore be
  // popped in the cycle after its write, as from the banks alone.
  logic [NumBanks-1:0][NumBankRows-1:0][Width-1:0] entry_q;
  position_t read_q;
  position_t tail_q;
  logic [FillWidth-1:0] fill_q;
  logic [FillWidth-1:0] stored_q;
  logic [NumRead-1:0][Width-1:0] head_q;
  logic [NumRead-1:0] head_valid_q;
  position_t mark_q;

  position_t read_d;
  position_t tail_d;
  logic [FillWidth-1:0] fill_d;
  logic [FillWidth-1:0] stored_d;
  logic [NumRead-1:0] head_valid_d;
  position_t mark_d;

  logic [OffsetWidth-1:0] write_count;
  logic [PopWidth-1:0] head_count;
  logic [PopWidth-1:0] remain;
  logic [PopWidth-1:0] need;
  logic [PopWidth-1:0] taken;
  logic [PopWidth-1:0] bypassed;

  always_comb begin
    write_count = '0;
    for (int port = 0; port < NumWrite; port++) begin
      write_count = write_count + OffsetWidth'(wr_valid_i[port]);
    end
  end

  // A drop keeps the entries written since the last mark, or none. The heads
  // then refill from the banks at the mark, which still hold every entry that
  // the heads held.
  position_t keep_from;
  position_t read_from;
  logic [FillWidth-1:0] kept;
  logic [FillWidth-1:0] stored_from;

  assign keep_from   = (mark_i || !keep_i) ? tail_q : mark_q;
  assign kept        = distance(keep_from, tail_q);
  assign read_from   = drop_i ? keep_from : read_q;
  assign stored_from = drop_i ? kept : stored_q;

  // refill counts
  always_comb begin
    head_count = '0;
    for (int read = 0; read < NumRead; read++) begin
      head_count = head_count + PopWidth'(head_valid_q[read]);
    end
    remain = drop_i ? '0 : head_count - pop_count_i;
    need = PopWidth'(NumRead) - remain;
    taken = (32'(stored_from) < 32'(need)) ? PopWidth'(stored_from) : need;
    bypassed = (32'(write_count) < 32'(need - taken)) ? PopWidth'(write_count) : need - taken;
  end

  // pointers and counts, in three copies
  always_comb begin
    mark_d = mark_i ? tail_q : mark_q;
    if (flush_i) begin
      read_d   = '0;
      tail_d   = '0;
      fill_d   = '0;
      stored_d = '0;
      mark_d   = '0;
    end else if (drop_i) begin
      read_d   = advance(keep_from, StepWidth'(taken) + StepWidth'(bypassed));
      tail_d   = advance(tail_q, StepWidth'(write_count));
      fill_d   = kept + FillWidth'(write_count);
      stored_d = kept + FillWidth'(write_count) - FillWidth'(taken) - FillWidth'(bypassed);
    end else begin
      read_d   = advance(read_q, StepWidth'(taken) + StepWidth'(bypassed));
      tail_d   = advance(tail_q, StepWidth'(write_count));
      fill_d   = fill_q - FillWidth'(pop_count_i) + FillWidth'(write_count);
      stored_d = stored_q + FillWidth'(write_count) - FillWidth'(taken) - FillWidth'(bypassed);
    end
  end

  typedef enum int unsigned {
    UpsetRead,
    UpsetTail,
    UpsetFill,
    UpsetStored,
    UpsetHeadValid,
    UpsetMark,
    NumUpsets
  } upset_e;

  logic [NumUpsets-1:0] upset;

  bht_tmr_reg #(
      .Width($bits(position_t))
  ) u_tmr_read (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (read_d),
      .q_o    (read_q),
      .upset_o(upset[UpsetRead])
  );

  bht_tmr_reg #(
      .Width($bits(position_t))
  ) u_tmr_tail (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (tail_d),
      .q_o    (tail_q),
      .upset_o(upset[UpsetTail])
  );

  bht_tmr_reg #(
      .Width(FillWidth)
  ) u_tmr_fill (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (fill_d),
      .q_o    (fill_q),
      .upset_o(upset[UpsetFill])
  );

  bht_tmr_reg #(
      .Width(FillWidth)
  ) u_tmr_stored (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (stored_d),
      .q_o    (stored_q),
      .upset_o(upset[UpsetStored])
  );

  bht_tmr_reg #(
      .Width(NumRead)
  ) u_tmr_head_valid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (head_valid_d),
      .q_o    (head_valid_q),
      .upset_o(upset[UpsetHeadValid])
  );

  bht_tmr_reg #(
      .Width($bits(position_t))
  ) u_tmr_mark (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (mark_d),
      .q_o    (mark_q),
      .upset_o(upset[UpsetMark])
  );

  assign upset_o = |upset;

  // banks
  logic [NumBanks-1:0][Width-1:0] read_bank_data;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic [BankBits-1:0] write_slot;
    logic [BankRowBits-1:0] write_row;
    logic [BankRowBits-1:0] read_row;
    logic write;
    logic [Width-1:0] write_value;

    // the tail's bank takes the cycle's first write, and banks below it
    // continue on the next row
    assign write_slot = (BankBits'(bank) >= tail_q.bank) ?
        BankBits'(bank) - tail_q.bank : BankBits'(bank + NumBanks - 32'(tail_q.bank));
    assign write_row = (BankBits'(bank) >= tail_q.bank) ? tail_q.row : next_row(tail_q.row);
    assign read_row = (BankBits'(bank) >= read_from.bank) ? read_from.row : next_row(read_from.row);

    always_comb begin
      write = 1'b0;
      write_value = '0;
      for (int port = 0; port < NumWrite; port++) begin
        if (wr_valid_i[port] && 32'(wr_offset_i[port]) == 32'(write_slot)) begin
          write = 1'b1;
          write_value = write_value | wr_data_i[port];
        end
      end
    end

    for (genvar row = 0; row < NumBankRows; row++) begin : g_row
      always_ff @(posedge clk_i) begin
        if (write && write_row == BankRowBits'(row)) begin
          entry_q[bank][row] <= write_value;
        end
      end
    end

    assign read_bank_data[bank] = entry_q[bank][read_row];
  end

  // oldest bank entries and the first writes of the cycle
  logic [NumRead-1:0][Width-1:0] bank_data;
  logic [NumRead-1:0][Width-1:0] bypass_data;

  for (genvar read = 0; read < NumRead; read++) begin : g_read
    logic [  BankBits:0] bank_sum;
    logic [BankBits-1:0] bank;

    assign bank_sum = (BankBits + 1)'(read_from.bank) + (BankBits + 1)'(read);
    assign bank = (32'(bank_sum) >= NumBanks) ? BankBits'(32'(bank_sum) - NumBanks) :
        BankBits'(bank_sum);
    assign bank_data[read] = read_bank_data[bank];

    always_comb begin
      bypass_data[read] = '0;
      for (int port = 0; port < NumWrite; port++) begin
        if (wr_valid_i[port] && 32'(wr_offset_i[port]) == read) begin
          bypass_data[read] = bypass_data[read] | wr_data_i[port];
        end
      end
    end
  end

  // head registers: kept entries move down, then bank entries, then writes
  for (genvar read = 0; read < NumRead; read++) begin : g_head
    logic [Width-1:0] head_d;
    logic head_load;

    always_comb begin
      head_d = '0;
      for (int source = 0; source < NumRead; source++) begin
        if (read < 32'(remain) && read + 32'(pop_count_i) == source) begin
          head_d = head_d | head_q[source];
        end
        if (read >= 32'(remain) && read - 32'(remain) < 32'(taken) &&
            read - 32'(remain) == source) begin
          head_d = head_d | bank_data[source];
        end
        if (read >= 32'(remain) + 32'(taken) && read - 32'(remain) - 32'(taken) == source) begin
          head_d = head_d | bypass_data[source];
        end
      end
    end

    assign head_load = drop_i || pop_count_i != '0 || !head_valid_q[read];

    assign head_valid_d[read] = !flush_i && read < 32'(remain) + 32'(taken) + 32'(bypassed);

    always_ff @(posedge clk_i) begin
      if (head_load) begin
        head_q[read] <= head_d;
      end
    end

    assign head_data_o[read] = head_q[read];
  end

  assign head_valid_o = head_valid_q;
  assign fill_o = fill_q;

endmodule
