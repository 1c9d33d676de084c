module bht_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic reset_reg_upset_o
);

  // Three chains of two flops, so only the last flop of each drives the vote.
  // The chains have the same inputs, so each process keeps its flops against
  // merging in synthesis.
  localparam int unsigned Chains = 3;

  logic [Chains-1:0] sync_q;

  for (genvar chain = 0; chain < Chains; chain++) begin : g_chain
    logic meta_q;
    logic last_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_q <= 1'b0;
        last_q <= 1'b0;
      end else begin
        meta_q <= 1'b1;
        last_q <= meta_q;
      end
    end

    assign sync_q[chain] = last_q;
  end

  logic vote;
  logic disagree;

  assign vote = (sync_q[0] & sync_q[1]) | (sync_q[1] & sync_q[2]) | (sync_q[0] & sync_q[2]);
  assign disagree = (sync_q[0] != sync_q[1]) || (sync_q[1] != sync_q[2]);

  // The chains can leave reset one cycle apart when rst_ni rises near a clock
  // edge, so a disagreement counts only once every chain was out of reset in
  // the cycle before.
  logic released_q;
  logic upset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
      upset_q    <= 1'b0;
    end else begin
      released_q <= &sync_q;
      upset_q    <= disagree && released_q;
    end
  end

  assign rst_no = vote;
  assign reset_reg_upset_o = upset_q;

endmodule
