module bht_tmr_reg #(
    parameter int unsigned                      Width      = 1,
    parameter logic                 [Width-1:0] ResetValue = '0,
    parameter bht_pkg::reset_mode_e             ResetMode  = bht_pkg::ResetAsync
) (
    input  logic             clk_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic             rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             we_i,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o,
    output logic             upset_o
);

  logic [Width-1:0] copy0_q;
  logic [Width-1:0] copy1_q;
  logic [Width-1:0] copy2_q;
  logic [Width-1:0] vote;
  logic [Width-1:0] next;

  assign vote = (copy0_q & copy1_q) | (copy1_q & copy2_q) | (copy0_q & copy2_q);
  assign next = we_i ? d_i : vote;

  // The copies have identical inputs, so synthesis would merge them into one
  // flop without the keep attribute on each process.
  if (ResetMode == bht_pkg::ResetAsync) begin : g_async
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy0_q <= ResetValue;
      end else begin
        copy0_q <= next;
      end
    end

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy1_q <= ResetValue;
      end else begin
        copy1_q <= next;
      end
    end

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy2_q <= ResetValue;
      end else begin
        copy2_q <= next;
      end
    end
  end else if (ResetMode == bht_pkg::ResetSync) begin : g_sync
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        copy0_q <= ResetValue;
      end else begin
        copy0_q <= next;
      end
    end

    (* keep *)
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        copy1_q <= ResetValue;
      end else begin
        copy1_q <= next;
      end
    end

    (* keep *)
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        copy2_q <= ResetValue;
      end else begin
        copy2_q <= next;
      end
    end
  end else begin : g_none
    (* keep *)
    always_ff @(posedge clk_i) begin
      copy0_q <= next;
    end

    (* keep *)
    always_ff @(posedge clk_i) begin
      copy1_q <= next;
    end

    (* keep *)
    always_ff @(posedge clk_i) begin
      copy2_q <= next;
    end
  end

  assign q_o = vote;
  assign upset_o = (copy0_q != copy1_q) || (copy1_q != copy2_q);

endmodule
