localparam int unsigned MaxLatency = 320;

localparam int unsigned PeriodCycles = SpecPeriod;
localparam int unsigned Skew = SpecSkew;

typedef bit [63:0] word_t;

// serial crc, one bit per step
function automatic bit [31:0] tb_crc_word(bit [31:0] state, word_t word);
  bit feedback;
  for (int i = 63; i >= 0; i--) begin
    feedback = state[31] ^ word[i];
    state = state << 1;
    if (feedback) state ^= 32'h04C1_1DB7;
  end
  return state;
endfunction

function automatic bit [31:0] tb_crc_bytes(byte unsigned bytes[$]);
  bit [31:0] state = 32'hFFFF_FFFF;
  bit feedback;
  foreach (bytes[n]) begin
    for (int i = 7; i >= 0; i--) begin
      feedback = state[31] ^ bytes[n][i];
      state = state << 1;
      if (feedback) state ^= 32'h04C1_1DB7;
    end
  end
  return state;
endfunction

function automatic int sign_extend(bit [31:0] value, int width);
  int shift = 32 - width;
  return int'(value << shift) >>> shift;
endfunction

function automatic int floor_div(int a, int b);
  int q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
endfunction

function automatic int popcount(int value);
  int n = 0;
  for (int i = 0; i < 32; i++) n += value[i];
  return n;
endfunction

// seeded gaussian from $urandom
function automatic real gauss();
  real u1, u2;
  u1 = (real'($urandom) + 1.0) / 4294967297.0;
  u2 = real'($urandom) / 4294967296.0;
  return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
endfunction

function automatic real uniform(real low, real high);
  return low + (high - low) * real'($urandom) / 4294967296.0;
endfunction

function automatic int urange(int low, int high);
  return low + int'($urandom % (high - low + 1));
endfunction
