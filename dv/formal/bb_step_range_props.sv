// Column norms and word bounds of the working matrix around one Givens step
module bb_step_range_props
  import bb_qr_pkg::*;
  import bb_cordic_range_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     in_valid,
    input qr_half_t in_data,
    input logic     out_valid,
    input qr_half_t out_data
);

  // Squares of 28-bit words summed over a column stay below 2^63.
  function automatic logic columns_within(input qr_half_t data);
    logic   result;
    longint norm;
    result = 1'b1;
    for (int col = 0; col < QR_HALF; col++) begin
      norm = 0;
      for (int row = 0; row < QR_ROWS; row++) begin
        norm += longint'(data[row][col].re) * longint'(data[row][col].re);
        norm += longint'(data[row][col].im) * longint'(data[row][col].im);
        result &= range_within(data[row][col].re, RANGE_NORM)
               && range_within(data[row][col].im, RANGE_NORM);
      end
      result &= norm <= RANGE_NORM * RANGE_NORM;
    end
    return result;
  endfunction

  a_norm_in :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid || columns_within(in_data));

  a_norm_out :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid || columns_within(out_data));

endmodule
