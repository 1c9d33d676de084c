module bht_ecc_decode_chk
  import bht_pkg::*;
(
    input logic [CodeWidth-1:0] code_i,
    input logic [CodeWidth-1:0] code_o,
    input logic                 corrected_o,
    input logic                 uncorrectable_o
);

  function automatic logic [CodeWidth-1:0][EccWidth-1:0] single_syndromes();
    logic [CodeWidth-1:0][EccWidth-1:0] syndromes;
    for (int i = 0; i < WordWidth; i++) begin
      syndromes[i] = ecc_check(WordWidth'(1) << i);
    end
    for (int j = 0; j < EccWidth; j++) begin
      syndromes[WordWidth+j] = EccWidth'(1) << j;
    end
    return syndromes;
  endfunction

  localparam logic [CodeWidth-1:0][EccWidth-1:0] SingleSyndrome = single_syndromes();

  function automatic logic is_code_word(logic [CodeWidth-1:0] code);
    return code[CodeWidth-1:WordWidth] == ecc_check(code[WordWidth-1:0]);
  endfunction

  // whether one inverted bit explains the syndrome
  logic [EccWidth-1:0] syndrome;
  logic single;

  always_comb begin
    syndrome = code_i[CodeWidth-1:WordWidth] ^ ecc_check(code_i[WordWidth-1:0]);
    single   = 1'b0;
    for (int i = 0; i < CodeWidth; i++) begin
      if (syndrome == SingleSyndrome[i]) single = 1'b1;
    end
  end

  // The decoder has no clock, so the checks are sampled whenever its input
  // changes, on the values that it held until then.
  no_error_unchanged :
  assert property (@(code_i) syndrome != '0 || (code_o == code_i && !corrected_o && !uncorrectable_o))
  else $error("%m: word %h without error decoded as %h", $sampled(code_i), $sampled(code_o));

  one_outcome_per_error :
  assert property (@(code_i) syndrome == '0 || corrected_o != uncorrectable_o)
  else
    $error(
        "%m: word %h flagged corrected %b, uncorrectable %b",
        $sampled(
            code_i
        ),
        $sampled(
            corrected_o
        ),
        $sampled(
            uncorrectable_o
        )
    );

  corrected_to_nearest :
  assert property (@(code_i) !corrected_o || (is_code_word(
      code_o
  ) && $countones(
      code_o ^ code_i
  ) == 1))
  else $error("%m: word %h corrected to %h", $sampled(code_i), $sampled(code_o));

  uncorrectable_without_single :
  assert property (@(code_i) !uncorrectable_o || !single)
  else $error("%m: word %h with one inverted bit flagged uncorrectable", $sampled(code_i));

endmodule

bind bht_ecc_decode bht_ecc_decode_chk u_chk (.*);
