// K-best search types and helpers
package bb_kbest_pkg;
  import bb_pkg::*;

  localparam int unsigned KB_POINTS = BB_PAM_POINTS;  // PAM points of the widest axis
  localparam int unsigned KB_ODD = KB_POINTS / 2;  // odd magnitudes 1 .. KB_POINTS - 1
  localparam int unsigned KB_MULT_W = BB_R_W + BB_BITS_AXIS + 1;  // R entry times a point, signed
  localparam int unsigned KB_THRESH_W = BB_RES_W;  // r times a point, cut
  localparam int unsigned KB_PI_W = $clog2(BB_BITS_AXIS * (1 << (BB_LLR_W - 1)) + 1);
  localparam int unsigned KB_METRIC_W = BB_METRIC_W + 1;  // invalid flag above the key
  localparam int unsigned KB_UPD_ROWS = 6;  // rows of streams 0..2 take updates
  localparam int unsigned KB_ROW_W = $clog2(BB_ROWS);

  // per-vector data that rides beside the survivors
  typedef struct packed {
    logic [KB_ROW_W-1:0]                      row;
    logic                                     norm_linf;
    logic [2:0]                               apriori_scale;
    logic [2:0]                               n_streams;
    logic [BB_STREAMS-1:0]                    zero_diag;
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0]      mods;
    logic [BB_STREAMS-1:0][BB_R_W-1:0]        r_diag;
    logic [BB_R_W-1:0]                        r_row;          // r_diag of this row's stream
    logic [BB_OFFDIAG-1:0][2*BB_R_W-1:0]      r_off;
    logic [BB_ROWS-1:0][BB_LEVEL_PRIOR_W-1:0] level_prior;
  } bb_kbest_ctx_t;

  // One expansion on its way to selection, at the largest K. A level builds
  // its own with the parent width of its K.
  typedef struct packed {
    logic                    invalid;
    logic [BB_METRIC_W-1:0]  key;
    logic [BB_METRIC_W-1:0]  c;
    logic [BB_METRIC_W-1:0]  a;
    logic [BB_PARENT_W-1:0]  parent;
    logic [BB_PAM_IDX_W-1:0] symbol;
  } bb_kbest_cand_t;

  typedef logic [BB_ROWS-1:0][BB_RES_W-1:0] bb_kbest_res_t;

  function automatic logic [BB_METRIC_W-1:0] bb_kbest_usat20(input logic [BB_METRIC_W+1:0] x);
    return (x[BB_METRIC_W+1:BB_METRIC_W] != '0) ? '1 : x[BB_METRIC_W-1:0];
  endfunction

  // value times a constant, as a sum of shifted copies
  function automatic logic signed [KB_MULT_W-1:0] bb_kbest_times(
      input logic signed [KB_MULT_W-1:0] value, input int unsigned factor);
    logic signed [KB_MULT_W-1:0] sum;
    sum = '0;
    for (int bit_index = 0; bit_index < BB_BITS_AXIS; bit_index++) begin
      if (factor[bit_index]) sum = sum + (value <<< bit_index);
    end
    return sum;
  endfunction

  // A non-negative multiple of r, cut to the residual width. A multiple that
  // does not fit lies beyond every residual, and |b - r s| then lies far above
  // the limit of q, so its flag stands in for the upper bits.
  typedef struct packed {
    logic                   beyond;
    logic [KB_THRESH_W-1:0] value;
  } bb_kbest_mult_t;

  function automatic bb_kbest_mult_t bb_kbest_cut(input logic [KB_MULT_W-1:0] x);
    return '{beyond: x[KB_MULT_W-1:KB_THRESH_W] != '0, value: x[KB_THRESH_W-1:0]};
  endfunction

  function automatic logic signed [BB_RES_W-1:0] bb_kbest_sat_res(
      input logic signed [KB_MULT_W:0] x);
    localparam logic signed [KB_MULT_W:0] Max = (1 <<< (BB_RES_W - 1)) - 1;
    localparam logic signed [KB_MULT_W:0] Min = -(1 <<< (BB_RES_W - 1));
    if (x > Max) return Max[BB_RES_W-1:0];
    if (x < Min) return Min[BB_RES_W-1:0];
    return x[BB_RES_W-1:0];
  endfunction

endpackage
