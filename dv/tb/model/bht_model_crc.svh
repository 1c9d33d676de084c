// model arithmetic mixes int and longint on purpose, and class members defeat the usage check
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
class bht_model_crc;

  static function bit [31:0] add_bits(bit [31:0] crc, bit [63:0] data, int width);
    bit feedback;
    for (int i = width - 1; i >= 0; i--) begin
      feedback = crc[31] ^ data[i];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc ^= 32'h04C1_1DB7;
    end
    return crc;
  endfunction

  static function bit [31:0] add_byte(bit [31:0] crc, bit [7:0] value);
    return add_bits(crc, {56'b0, value}, 8);
  endfunction

  static function bit [31:0] add_word(bit [31:0] crc, bit [63:0] word);
    return add_bits(crc, word, 64);
  endfunction

endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
