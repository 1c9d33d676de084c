// model arithmetic mixes int and longint on purpose, and class members defeat the usage check
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
class bht_model_cfg;
  bit [17:0] link_enable;
  int k_field;
  int bend_tol;
  int peak_threshold;
  int min_layers;
  int phi_boundary;
  int phi_margin;
  int phi_origin[2];
  int eta_boundary[4];
  int eta_margin;
  int residual_cut;
  int chi2_cut;
  int qpt_gain;
  int vertex_window;
  int vertex_weight[32];

  static function int sext(longint value, int width);
    longint sign;
    longint field;
    sign  = longint'(1) << (width - 1);
    field = value & ((longint'(1) << width) - 1);
    return int'((field ^ sign) - sign);
  endfunction

  function new(bit [31:0] word[16]);
    link_enable = word[0][17:0];
    k_field = int'(word[1][15:0]);
    bend_tol = int'(word[1][23:16]);
    peak_threshold = int'(word[1][26:24]);
    min_layers = int'(word[1][30:28]);
    phi_boundary = int'(word[2][13:0]);
    phi_margin = int'(word[2][27:16]);
    phi_origin[0] = int'(word[3][13:0]);
    phi_origin[1] = int'(word[3][29:16]);
    eta_boundary[0] = 0;
    eta_boundary[1] = sext(longint'(word[4][11:0]), 12);
    eta_boundary[2] = sext(longint'(word[4][27:16]), 12);
    eta_boundary[3] = sext(longint'(word[5][11:0]), 12);
    eta_margin = int'(word[5][27:16]);
    residual_cut = int'(word[6][11:0]);
    chi2_cut = int'(word[6][27:16]);
    qpt_gain = int'(word[7][15:0]);
    vertex_window = int'(word[7][23:16]);
    for (int i = 0; i < 32; i++) vertex_weight[i] = int'(word[8+i/4][8*(i%4)+:8]);
  endfunction

endclass
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
