// Residual update of one chosen child, b[row] - coef[row] * s for the rows
// of the streams below. The level folds the axis rule, the sign of the
// coefficient and the rows that must stay unchanged into the table.
module bb_kbest_update
  import bb_pkg::*;
  import bb_kbest_pkg::*;
(
    input bb_kbest_res_t in_b,
    input logic [BB_PAM_IDX_W-1:0] in_symbol,
    input logic [BB_PAM_IDX_W-1:0] half_points,
    input logic [KB_UPD_ROWS-1:0][KB_ODD-1:0][KB_MULT_W-1:0] coef_odd,  // coef * (2o + 1)
    output bb_kbest_res_t out_b
);

  localparam int unsigned OddW = $clog2(KB_ODD);

  logic            negative;
  logic [OddW-1:0] odd;

  // half_points is a power of two, so the sign is one bit of the index and
  // the odd magnitude is the index below it, inverted for negative points
  always_comb begin
    negative = (in_symbol & half_points) == '0;
    odd      = OddW'((in_symbol ^ {BB_PAM_IDX_W{negative}}) & (half_points - 1'b1));
  end

  always_comb begin
    out_b = in_b;
    for (int row = 0; row < KB_UPD_ROWS; row++) begin
      logic signed [KB_MULT_W:0] b_ext;
      logic signed [KB_MULT_W:0] prod;
      b_ext      = (KB_MULT_W + 1)'($signed(in_b[row]));
      prod       = (KB_MULT_W + 1)'($signed(coef_odd[row][odd]));
      out_b[row] = bb_kbest_sat_res(negative ? b_ext + prod : b_ext - prod);
    end
  end

endmodule
