module bht_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic reset_reg_upset_o
);

  // two stages kept as separate flops, so only the last one drives resets
  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = sync_q;
  assign reset_reg_upset_o = 1'b0;

endmodule
