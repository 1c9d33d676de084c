// the assertions sample the reset that the unit uses asynchronously
// verilator lint_off SYNCASYNCNET
module bht_geom_chk
  import bht_pkg::*;
#(
    parameter int unsigned Latency = LatGeom
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       flush_i,
    // only the slot and valid bits are checked
    // verilator lint_off UNUSEDSIGNAL
    input lane_slot_t                 align_geom_lane_i,
    input geom_stub_t                 geom_dist_stub_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic                       geom_reg_bend_drop_o,
    input logic                       geom_reg_lut_ack_o,
    input logic       [WordWidth-1:0] geom_reg_lut_rdata_o,
    input logic                       lut_lookup,
    input logic                       lut_config,
    input logic                       lut_read_q,
    input logic       [WordWidth-1:0] lut_rdata
);

  // every stub looked up leaves, kept or dropped, exactly Latency cycles later
  logic [Latency-1:0] expected_q;
  logic config_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      config_q   <= 1'b0;
    end else begin
      expected_q <= flush_i ? '0 : {expected_q[Latency-2:0], lut_lookup};
      config_q   <= lut_config;
    end
  end

  fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (geom_dist_stub_o.valid || geom_reg_bend_drop_o) == expected_q[Latency-1]);

  kept_or_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(geom_dist_stub_o.valid && geom_reg_bend_drop_o));

  config_in_free_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lut_config && align_geom_lane_i.slot));

  one_table_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lut_config && lut_lookup));

  ack_after_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) geom_reg_lut_ack_o == config_q);

  single_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(geom_reg_lut_ack_o && lut_config));

  read_acknowledged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lut_read_q |-> geom_reg_lut_ack_o);

  read_data_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lut_read_q |=> geom_reg_lut_rdata_o == $past(
      lut_rdata
  ));

  read_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lut_read_q |=> $stable(
      geom_reg_lut_rdata_o
  ));

endmodule
// verilator lint_on SYNCASYNCNET

bind bht_geom bht_geom_chk #(.Latency(Latency)) u_chk (.*);
