module bht_ram_1p #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // arrays past this size cannot stay in flops
  localparam int unsigned FlopMaxBits = 4096;

`ifdef BHT_SRAM_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = 1'b0;
`endif
  localparam bit UseMacros = MacrosEnabled && (Depth * Width > FlopMaxBits);

  if (UseMacros) begin : g_macro
`ifdef BHT_SRAM_MACROS
    // the 64-bit macro tiled in depth and width, with a narrow macro beside
    // the last whole column when up to 8 bits remain (a code word's check bits)
    localparam int unsigned TileDepth = 256;
    localparam int unsigned TileWidth = 64;
    localparam int unsigned NarrowWidth = 8;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned NumRows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Remainder = Width % TileWidth;
    localparam bit UseNarrow = Width > TileWidth && Remainder != 0 && Remainder <= NarrowWidth;
    localparam int unsigned NumCols = UseNarrow ? Width / TileWidth :
        (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (NumRows > 1) ? $clog2(NumRows) : 1;
    localparam int unsigned ExtAddrWidth = TileAddrWidth + RowWidth;
    localparam int unsigned ExtWidth = NumCols * TileWidth + (UseNarrow ? NarrowWidth : 0);

    logic [ExtAddrWidth-1:0] addr_ext;
    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;
    logic [ExtWidth-1:0] wdata_ext;
    logic [NumRows-1:0][ExtWidth-1:0] rdata_ext;
    logic [ExtWidth-1:0] rdata_sel;

    assign addr_ext = ExtAddrWidth'(addr_i);
    assign tile_addr = addr_ext[TileAddrWidth-1:0];
    assign row = addr_ext[ExtAddrWidth-1:TileAddrWidth];
    assign wdata_ext = ExtWidth'(wdata_i);

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    for (genvar r = 0; r < NumRows; r++) begin : g_row
      logic tile_req;
      assign tile_req = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < NumCols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;
        assign tile_wdata = wdata_ext[c*TileWidth+:TileWidth];
        assign rdata_ext[r][c*TileWidth+:TileWidth] = tile_rdata;

        RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (
            .A_CLK      (clk_i),
            .A_MEN      (tile_req),
            .A_WEN      (we_i),
            .A_REN      (!we_i),
            .A_ADDR     (tile_addr),
            .A_DIN      (tile_wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (tile_rdata),
            .A_BM       ({TileWidth{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end

      if (UseNarrow) begin : g_narrow
        logic [NarrowWidth-1:0] narrow_wdata;
        logic [NarrowWidth-1:0] narrow_rdata;
        assign narrow_wdata = wdata_ext[NumCols*TileWidth+:NarrowWidth];
        assign rdata_ext[r][NumCols*TileWidth+:NarrowWidth] = narrow_rdata;

        RM_IHPSG13_1P_256x8_c3_bm_bist u_sram (
            .A_CLK      (clk_i),
            .A_MEN      (tile_req),
            .A_WEN      (we_i),
            .A_REN      (!we_i),
            .A_ADDR     (tile_addr),
            .A_DIN      (narrow_wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (narrow_rdata),
            .A_BM       ({NarrowWidth{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end
    end

    assign rdata_sel = rdata_ext[read_row_q];
    assign rdata_o   = rdata_sel[Width-1:0];
`endif
  end else begin : g_flop
    // also the simulation model of the macros
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
