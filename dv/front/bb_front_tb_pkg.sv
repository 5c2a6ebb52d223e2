// Front-end testbench functions
package bb_front_tb_pkg;

  import bb_pkg::*;

  // Rows the QR stand-in writes: a fixed function of the request, so the
  // testbench can tell which row a vector was rotated with.
  function automatic logic [1:0] stub_perm(input int unsigned k, input logic [2:0] n_streams);
    if (k < n_streams) begin
      return 2'(n_streams - 1 - k);
    end
    return 2'(k);
  endfunction

  function automatic bb_chan_row_t stub_row(input bb_qr_req_t req);
    bb_chan_row_t row;
    row = '0;
    for (int k = 0; k < BB_STREAMS; k++) begin
      row.perm[k] = stub_perm(k, req.n_streams);
      if (k < req.n_streams) begin
        row.mods[k]   = req.mods[row.perm[k]];
        row.r_diag[k] = BB_R_W'(int'(req.addr) * 4 + k + 1);
        for (int i = 0; i < BB_ANTENNAS; i++) begin
          row.qh[k][i] = req.h[row.perm[k]][i];
        end
      end
    end
    for (int p = 0; p < BB_OFFDIAG; p++) begin
      row.r_off[p] = (2 * BB_R_W)'({8'(req.g_exp), req.h[0][p%BB_ANTENNAS]})
                   ^ (2 * BB_R_W)'({8'(p), 16'(req.addr), 16'(0)})
                   ^ ((2 * BB_R_W)'(req.n_rx) << (2 * BB_R_W - BB_NRX_W));
    end
    return row;
  endfunction

  function automatic longint sat(input longint value, input int bits);
    longint hi;
    longint lo;
    hi = (longint'(1) <<< (bits - 1)) - 1;
    lo = -(longint'(1) <<< (bits - 1));
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  function automatic longint round_shift(input longint value, input int n);
    return (value + (longint'(1) <<< (n - 1))) >>> n;
  endfunction

  // t has 14 fraction bits and g 8, y~ has BB_R_FRAC
  localparam int YT_SHIFT = 14 + 8 - BB_R_FRAC;

  // y~ in plain integer arithmetic
  function automatic logic [BB_ROWS-1:0][BB_RES_W-1:0] expect_ytil(
      input bb_chan_row_t row, input logic [BB_ANTENNAS-1:0][31:0] y, input logic [15:0] g,
      input logic [BB_G_EXP_W-1:0] g_exp, input logic [2:0] n_streams);
    logic [BB_ROWS-1:0][BB_RES_W-1:0] ytil;
    ytil = '0;
    for (int k = 0; k < BB_STREAMS; k++) begin
      longint z_re;
      longint z_im;
      longint t_re;
      longint t_im;
      if (k >= n_streams) continue;
      z_re = 0;
      z_im = 0;
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        longint qr;
        longint qi;
        longint yr;
        longint yi;
        qr = longint'($signed(row.qh[k][i][15:0]));
        qi = longint'($signed(row.qh[k][i][31:16]));
        yr = longint'($signed(y[i][15:0]));
        yi = longint'($signed(y[i][31:16]));
        z_re += qr * yr - qi * yi;
        z_im += qr * yi + qi * yr;
      end
      t_re = sat(round_shift(z_re, 15), 16);
      t_im = sat(round_shift(z_im, 15), 16);
      ytil[2*k] = BB_RES_W'(sat(round_shift(t_re * longint'(g), YT_SHIFT - int'(g_exp)), BB_RES_W));
      ytil[2*k+1] =
          BB_RES_W'(sat(round_shift(t_im * longint'(g), YT_SHIFT - int'(g_exp)), BB_RES_W));
    end
    return ytil;
  endfunction

  function automatic logic [BB_ROWS-1:0][BB_LEVEL_PRIOR_W-1:0] expect_level_prior(
      input bb_chan_row_t row, input logic [BB_LLR_BITS-1:0] prior);
    logic [BB_ROWS-1:0][BB_LEVEL_PRIOR_W-1:0] level;
    level = '0;
    for (int k = 0; k < BB_STREAMS; k++) begin
      int m;
      m = int'(bb_bits_per_axis(row.mods[k]));
      for (int axis = 0; axis < 2; axis++) begin
        for (int i = 0; i < m; i++) begin
          int slot;
          slot = BB_SLOTS_PER_STREAM * int'(row.perm[k]) + axis * m + i;
          level[2*k+axis][8*i+:8] = prior[8*slot+:8];
        end
      end
    end
    return level;
  endfunction

endpackage
