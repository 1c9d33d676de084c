class bht_config;
  bit [17:0] link_enable;
  int k;
  int bend_tol;
  int peak_threshold;
  int min_layers;
  int phi_boundary;
  int phi_margin;
  int phi_origin[2];
  int eta_boundary[1:3];
  int eta_margin;
  int residual_cut;
  int chi2_cut;
  int qpt_gain;
  int vertex_window;
  int vertex_weight[32];

  function new();
    link_enable = '1;
    k = 7000;
    bend_tol = 32;
    peak_threshold = 5;
    min_layers = 4;
    phi_boundary = 8192;
    phi_margin = 512;
    phi_origin = '{4096, 12288};
    eta_boundary[1] = -512;
    eta_boundary[2] = 0;
    eta_boundary[3] = 512;
    eta_margin = 64;
    residual_cut = 1024;
    chi2_cut = 4095;
    qpt_gain = 2397;
    vertex_window = 4;
    foreach (vertex_weight[i]) vertex_weight[i] = 32 - i;
  endfunction

  function bht_config copy();
    bht_config other = new();
    other.link_enable = link_enable;
    other.k = k;
    other.bend_tol = bend_tol;
    other.peak_threshold = peak_threshold;
    other.min_layers = min_layers;
    other.phi_boundary = phi_boundary;
    other.phi_margin = phi_margin;
    other.phi_origin = phi_origin;
    other.eta_boundary = eta_boundary;
    other.eta_margin = eta_margin;
    other.residual_cut = residual_cut;
    other.chi2_cut = chi2_cut;
    other.qpt_gain = qpt_gain;
    other.vertex_window = vertex_window;
    other.vertex_weight = vertex_weight;
    return other;
  endfunction

  // staging word at offset 4 * index
  function bit [31:0] word(int index);
    bit [31:0] value = '0;
    case (index)
      0: value[17:0] = link_enable;
      1: begin
        value[15:0]  = 16'(k);
        value[23:16] = 8'(bend_tol);
        value[26:24] = 3'(peak_threshold);
        value[30:28] = 3'(min_layers);
      end
      2: begin
        value[13:0]  = 14'(phi_boundary);
        value[27:16] = 12'(phi_margin);
      end
      3: begin
        value[13:0]  = 14'(phi_origin[0]);
        value[29:16] = 14'(phi_origin[1]);
      end
      4: begin
        value[11:0]  = 12'(eta_boundary[1]);
        value[27:16] = 12'(eta_boundary[2]);
      end
      5: begin
        value[11:0]  = 12'(eta_boundary[3]);
        value[27:16] = 12'(eta_margin);
      end
      6: begin
        value[11:0]  = 12'(residual_cut);
        value[27:16] = 12'(chi2_cut);
      end
      7: begin
        value[15:0]  = 16'(qpt_gain);
        value[23:16] = 8'(vertex_window);
      end
      default: begin
        for (int n = 0; n < 4; n++) value[8*n+:8] = 8'(vertex_weight[4*(index-8)+n]);
      end
    endcase
    return value;
  endfunction

  // mask of the bits that a staging word keeps
  static function bit [31:0] word_mask(int index);
    case (index)
      0: return 32'h0003_FFFF;
      1: return 32'h77FF_FFFF;
      2: return 32'h0FFF_3FFF;
      3: return 32'h3FFF_3FFF;
      4, 5, 6: return 32'h0FFF_0FFF;
      7: return 32'h00FF_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction
endclass
