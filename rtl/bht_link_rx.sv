module bht_link_rx
  import bht_pkg::*;
#(
    parameter int unsigned Stubs = StubsPerFrame,
    parameter int unsigned Depth = ElasticDepth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 rx_valid_i,
    input logic                 rx_ctrl_i,
    input logic [WordWidth-1:0] rx_data_i,

    output logic rx_timer_header_o,

    input  logic     align_rx_window_i,
    input  logic     align_rx_drop_i,
    input  logic     align_rx_pop_i,
    output logic     rx_align_present_o,
    output rx_word_t rx_align_word_o
);

  localparam int unsigned IndexWidth = $clog2(Stubs + 2);
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned FillWidth = $clog2(Depth + 1);
  localparam logic [IndexWidth-1:0] TrailerIndex = IndexWidth'(Stubs + 1);

  logic                           taken;
  logic                           valid_q;

  // kind fields only
  /* verilator lint_off UNUSEDSIGNAL */
  header_word_t                   header_in;
  header_word_t                   header_s1;
  trailer_word_t                  trailer_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           valid_s1;
  logic                           ctrl_s1;
  logic          [ WordWidth-1:0] data_s1;

  logic                           in_frame_q;
  logic                           in_frame;
  logic                           in_frame_d;
  logic          [IndexWidth-1:0] index_q;
  logic                           header_taken_q;
  logic          [          31:0] crc_q;
  logic          [          31:0] crc_next;

  logic                           accept_header;
  logic                           frame_word;
  logic                           trailer_slot;
  logic                           is_trailer;
  logic                           fault;
  logic                           write;
  logic                           pop;
  rx_word_t                       entry;

  rx_word_t      [     Depth-1:0] buffer_q;
  logic          [  PtrWidth-1:0] wr_ptr_q;
  logic          [  PtrWidth-1:0] rd_ptr_q;
  logic          [  PtrWidth-1:0] wr_addr;
  logic          [ FillWidth-1:0] fill_q;

  // a word right after a valid cycle is ignored, even if that word was ignored too
  assign taken = rx_valid_i & ~valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      valid_s1 <= 1'b0;
    end else begin
      valid_q  <= rx_valid_i;
      valid_s1 <= taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (taken) begin
      ctrl_s1 <= rx_ctrl_i;
      data_s1 <= rx_data_i;
    end
  end

  assign header_in = header_word_t'(rx_data_i);
  assign rx_timer_header_o = taken & rx_ctrl_i & (header_in.kind == KindHeader);

  // frame parse
  assign header_s1 = header_word_t'(data_s1);
  assign trailer_s1 = trailer_word_t'(data_s1);
  assign in_frame = in_frame_q & ~align_rx_drop_i;

  assign accept_header = valid_s1 & ctrl_s1 & (header_s1.kind == KindHeader) &
      align_rx_window_i & ~header_taken_q & ~in_frame;
  assign frame_word = valid_s1 & in_frame;
  assign trailer_slot = (index_q == TrailerIndex);
  assign is_trailer = ctrl_s1 & (trailer_s1.kind == KindTrailer);
  assign fault = trailer_slot ? ~is_trailer : ctrl_s1;
  assign write = accept_header | frame_word;

  assign entry = '{
          ctrl: ctrl_s1,
          is_header: accept_header,
          is_trailer: frame_word & trailer_slot & is_trailer,
          crc_ok: (trailer_s1.crc == crc_q),
          data: data_s1
      };

  always_comb begin
    in_frame_d = in_frame;
    if (accept_header) begin
      in_frame_d = 1'b1;
    end else if (frame_word && (fault || trailer_slot)) begin
      in_frame_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      index_q <= '0;
    end else begin
      in_frame_q <= in_frame_d;
      if (accept_header) begin
        index_q <= IndexWidth'(1);
      end else if (frame_word) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  // one header per window, so a frame cut by a fault cannot restart inside it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_taken_q <= 1'b0;
    end else if (!align_rx_window_i) begin
      header_taken_q <= 1'b0;
    end else if (accept_header) begin
      header_taken_q <= 1'b1;
    end
  end

  // crc over header and stubs
  assign crc_next = crc32_update(accept_header ? CrcInit : crc_q, data_s1);

  always_ff @(posedge clk_i) begin
    if (accept_header || (frame_word && !trailer_slot)) begin
      crc_q <= crc_next;
    end
  end

  // elastic buffer
  assign pop = align_rx_pop_i & ~align_rx_drop_i;
  assign wr_addr = align_rx_drop_i ? '0 : wr_ptr_q;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (write) begin
      buffer_q[wr_addr] <= entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fill_q   <= '0;
    end else if (align_rx_drop_i) begin
      wr_ptr_q <= write ? PtrWidth'(1 % Depth) : '0;
      rd_ptr_q <= '0;
      fill_q   <= FillWidth'(write);
    end else begin
      if (write) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (write != pop) begin
        fill_q <= write ? fill_q + 1'b1 : fill_q - 1'b1;
      end
    end
  end

  assign rx_align_present_o = (fill_q != '0);
  assign rx_align_word_o = buffer_q[rd_ptr_q];

endmodule
