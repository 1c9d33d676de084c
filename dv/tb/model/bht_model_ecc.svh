// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
typedef enum int {
  BhtModelEccClean,
  BhtModelEccSingle,
  BhtModelEccUncorrectable,
  BhtModelEccUnknown
} bht_model_ecc_e;

// (72,64) code of the geometry tables, check bits in 71:64
class bht_model_ecc;
  static bit [7:0] column[64];
  static bit ready;

  // odd-weight columns in ascending order, the 56 of weight 3 first, then weight 5
  static function void build();
    int next;
    bit [7:0] listed[8] = '{8'h1F, 8'h2F, 8'h37, 8'h3B, 8'h3D, 8'h3E, 8'h4F, 8'h57};
    if (ready) return;
    next = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 256; value++) begin
        if ($countones(8'(value)) == weight && next < 64) begin
          column[next] = 8'(value);
          next++;
        end
      end
    end
    for (int i = 0; i < 8; i++)
    if (column[56+i] != listed[i])
      $fatal(
          1, "code column %0d is %h, the specification lists %h", 56 + i, column[56+i], listed[i]
      );
    ready = 1'b1;
  endfunction

  static function bit [7:0] check(bit [63:0] data);
    bit [7:0] value = '0;
    build();
    for (int i = 0; i < 64; i++) if (data[i]) value ^= column[i];
    return value;
  endfunction

  static function bit [71:0] encode(bit [63:0] data);
    return {check(data), data};
  endfunction

  // outcome of a read, with the entry to use
  static function bht_model_ecc_e decode(bit [71:0] code, output bit [63:0] data);
    bit [7:0] syndrome;
    build();
    data = code[63:0];
    syndrome = code[71:64] ^ check(code[63:0]);
    if (syndrome == '0) return BhtModelEccClean;
    if ($countones(syndrome) == 1) return BhtModelEccSingle;
    for (int i = 0; i < 64; i++) begin
      if (column[i] == syndrome) begin
        data[i] = !data[i];
        return BhtModelEccSingle;
      end
    end
    return BhtModelEccUncorrectable;
  endfunction
endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on UNUSEDSIGNAL
