// the assertions sample the reset that the unit uses asynchronously
// verilator lint_off SYNCASYNCNET
module bht_geom_chk
  import bht_pkg::*;
#(
    parameter int unsigned PairIndex = 0,
    parameter int unsigned LutDepth = 2 ** LutIndexWidth,
    parameter int unsigned Latency = LatGeom,
    localparam int unsigned LutAddrWidth = $clog2(LutDepth)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          flush_i,
    // only a few fields of these are checked
    // verilator lint_off UNUSEDSIGNAL
    input lane_slot_t                    align_geom_lane_i,
    input geom_stub_t                    geom_dist_stub_o,
    input geom_ecc_t                     geom_reg_ecc_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic                          geom_reg_bend_drop_o,
    input logic                          reg_geom_scrub_i,
    input lut_req_t                      reg_geom_lut_i,
    input logic                          geom_reg_lut_ack_o,
    input logic                          geom_reg_lut_error_o,
    input logic       [   WordWidth-1:0] geom_reg_lut_rdata_o,
    input logic                          lut_lookup,
    input logic                          lut_free,
    input logic                          lut_config,
    input logic                          writeback_valid,
    input logic                          writeback_take,
    input logic                          writeback_write,
    input logic       [   CodeWidth-1:0] writeback_code_q,
    input logic                          scrub_read,
    input logic                          lut_we,
    input logic       [LutAddrWidth-1:0] lut_addr,
    input logic       [   CodeWidth-1:0] lut_wcode,
    input logic       [   CodeWidth-1:0] lut_rcode
);

  function automatic logic [EccWidth-1:0] syndrome_of(logic [CodeWidth-1:0] code);
    return code[CodeWidth-1:WordWidth] ^ ecc_check(code[WordWidth-1:0]);
  endfunction

  // zero syndrome, a check bit alone, or one data column
  function automatic logic correctable(logic [CodeWidth-1:0] code);
    logic [EccWidth-1:0] syndrome;
    logic found;
    syndrome = syndrome_of(code);
    found = syndrome == '0 || $onehot(syndrome);
    for (int i = 0; i < WordWidth; i++) begin
      if (syndrome == EccColumn[i]) found = 1'b1;
    end
    return found;
  endfunction

  function automatic logic [WordWidth-1:0] corrected_entry(logic [CodeWidth-1:0] code);
    logic [WordWidth-1:0] entry;
    logic [ EccWidth-1:0] syndrome;
    entry = code[WordWidth-1:0];
    syndrome = syndrome_of(code);
    for (int i = 0; i < WordWidth; i++) begin
      if (syndrome == EccColumn[i]) entry[i] = !entry[i];
    end
    return entry;
  endfunction

  // every stub looked up leaves, kept or dropped, exactly Latency cycles later
  logic [Latency-1:0] expected_q;
  logic config_q;
  logic [2:0] config_read_q;
  logic [WordWidth-1:0] read_entry_q;
  logic read_failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q    <= '0;
      config_q      <= 1'b0;
      config_read_q <= '0;
    end else begin
      expected_q    <= flush_i ? '0 : {expected_q[Latency-2:0], lut_lookup};
      config_q      <= lut_config;
      config_read_q <= {config_read_q[1:0], lut_config && !reg_geom_lut_i.write};
    end
  end

  // the macro's word of an APB read, one cycle after its table cycle
  always_ff @(posedge clk_i) begin
    if (config_read_q[0]) begin
      read_entry_q  <= corrected_entry(lut_rcode);
      read_failed_q <= !correctable(lut_rcode);
    end
  end

  fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (geom_dist_stub_o.valid || geom_reg_bend_drop_o || geom_reg_ecc_o.drop) ==
      expected_q[Latency-1]);

  one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {geom_dist_stub_o.valid, geom_reg_bend_drop_o, geom_reg_ecc_o.drop}
  ));

  // table access
  one_table_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {lut_lookup, lut_config, writeback_take, scrub_read}
  ));

  config_in_free_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lut_config && align_geom_lane_i.slot));

  writeback_in_free_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(writeback_take && align_geom_lane_i.slot));

  scrub_in_free_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(scrub_read && align_geom_lane_i.slot));

  config_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reg_geom_lut_i.req && reg_geom_lut_i.pair == LutPairWidth'(PairIndex) && lut_free &&
      !geom_reg_lut_ack_o) == lut_config);

  writeback_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lut_free && !lut_config && writeback_valid) == writeback_take);

  scrub_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lut_free && !lut_config && !writeback_valid && reg_geom_scrub_i) == scrub_read);

  // table writes
  writeback_word_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    writeback_write |-> lut_we && lut_wcode == writeback_code_q && syndrome_of(
      lut_wcode
  ) == '0);

  writeback_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writeback_take && syndrome_of(
      writeback_code_q
  ) != '0 |-> !lut_we);

  table_write_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lut_we |-> syndrome_of(lut_wcode) == '0);

  config_write_corrected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lut_config && reg_geom_lut_i.write && correctable(
      reg_geom_lut_i.wcode
  ) |-> lut_we && lut_addr == LutAddrWidth'(reg_geom_lut_i.index) &&
      lut_wcode[WordWidth-1:0] == corrected_entry(
      reg_geom_lut_i.wcode
  ));

  config_write_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lut_config && reg_geom_lut_i.write && !correctable(
      reg_geom_lut_i.wcode
  ) |-> !lut_we);

  // register file side
  ack_after_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) geom_reg_lut_ack_o == config_q);

  single_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(geom_reg_lut_ack_o && lut_config));

  write_error_with_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lut_config && reg_geom_lut_i.write |=> geom_reg_lut_error_o == !correctable(
      $past(reg_geom_lut_i.wcode)
  ));

  read_data_after_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    config_read_q[2] |-> geom_reg_lut_error_o == read_failed_q &&
      geom_reg_lut_rdata_o == (read_failed_q ? '0 : read_entry_q));

  read_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !config_read_q[0] |=> $stable(
      geom_reg_lut_rdata_o
  ));

endmodule
// verilator lint_on SYNCASYNCNET

bind bht_geom bht_geom_chk #(
    .PairIndex(PairIndex),
    .LutDepth (LutDepth),
    .Latency  (Latency)
) u_chk (.*);
