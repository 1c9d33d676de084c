module bht_link_rx_chk
  import bht_pkg::*;
#(
    parameter int unsigned Depth = ElasticDepth,
    parameter int unsigned FillWidth = $clog2(Depth + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 write,
    input logic                 pop,
    input logic                 accept_header,
    input logic                 in_frame_q,
    input logic                 align_rx_pop_i,
    input logic                 align_rx_drop_i,
    input logic                 align_rx_window_i,
    input logic [FillWidth-1:0] fill_q
);

  // elastic buffer bounds
  assert_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(write && !pop && !align_rx_drop_i && fill_q == FillWidth'(Depth)));

  assert_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) align_rx_pop_i |-> fill_q != '0);

  assert_fill_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q <= FillWidth'(Depth));

  // a drop ends the frame and empties the buffer, apart from a header taken in that cycle
  assert_drop_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      align_rx_drop_i && !accept_header |=> fill_q == '0 && !in_frame_q);

  // headers only open a frame inside a window
  assert_header_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_header |-> align_rx_window_i);

endmodule

bind bht_link_rx bht_link_rx_chk #(
    .Depth(Depth)
) u_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .write            (write),
    .pop              (pop),
    .accept_header    (accept_header),
    .in_frame_q       (in_frame_q),
    .align_rx_pop_i   (align_rx_pop_i),
    .align_rx_drop_i  (align_rx_drop_i),
    .align_rx_window_i(align_rx_window_i),
    .fill_q           (fill_q)
);
