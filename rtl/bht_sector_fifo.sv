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
    output logic [  NumRead-1:0][      Width-1:0] head_data_o,
    output logic [FillWidth-1:0]                  fill_o
);

  // entries shift towards the head on every pop, so both read ports are plain flops
  logic [Depth-1:0][Width-1:0] entry_q;
  logic [Depth-1:0][Width-1:0] entry_d;
  logic [Depth-1:0] entry_en;
  logic [FillWidth-1:0] fill_q;
  logic [FillWidth-1:0] fill_d;
  logic [FillWidth-1:0] base;
  logic [NumWrite-1:0][FillWidth-1:0] target;
  logic [OffsetWidth-1:0] write_count;

  // the writer numbers its writes of a cycle from 0 in port order, so the
  // positions do not wait for its own accept decision
  assign base = fill_q - FillWidth'(pop_count_i);

  always_comb begin
    write_count = '0;
    for (int port = 0; port < NumWrite; port++) begin
      target[port] = base + FillWidth'(wr_offset_i[port]);
      write_count  = write_count + OffsetWidth'(wr_valid_i[port]);
    end
  end

  assign fill_d = base + FillWidth'(write_count);

  // entry update
  for (genvar slot = 0; slot < Depth; slot++) begin : g_entry
    logic [NumWrite-1:0] hit;
    logic [Width-1:0] write_value;
    logic [Width-1:0] shift_value;

    for (genvar port = 0; port < NumWrite; port++) begin : g_hit
      assign hit[port] = wr_valid_i[port] && target[port] == FillWidth'(slot);
    end

    always_comb begin
      write_value = '0;
      for (int port = 0; port < NumWrite; port++) begin
        write_value = write_value | ({Width{hit[port]}} & wr_data_i[port]);
      end
    end

    always_comb begin
      shift_value = entry_q[slot];
      for (int step = 1; step <= NumRead; step++) begin
        if (pop_count_i == PopWidth'(step) && slot + step < Depth) begin
          shift_value = entry_q[(slot+step<Depth)?slot+step : slot];
        end
      end
    end

    assign entry_d[slot]  = (|hit) ? write_value : shift_value;
    assign entry_en[slot] = (|hit) || pop_count_i != '0;

    always_ff @(posedge clk_i) begin
      if (entry_en[slot]) begin
        entry_q[slot] <= entry_d[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (flush_i) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_d;
    end
  end

  assign head_data_o = entry_q[NumRead-1:0];
  assign fill_o = fill_q;

endmodule
