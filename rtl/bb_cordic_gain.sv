// CORDIC gain correction, (z * 39797) >> 16 by shift and add.
//
// 39797 is 2^15 + 2^13 - 2^10 - 2^7 - 2^4 + 2^2 + 1. We sum the four low
// terms and the three high terms separately, then floor the low sum by 2^10
// before adding the high sum. Flooring a partial sum whose partner is a
// multiple of 2^10 is exact. The low sum is the widest adder, QR_W + 8 bits,
// which is 36 with 28-bit working words.
module bb_cordic_gain
  import bb_qr_pkg::*;
(
    input  logic     clk,
    input  qr_word_t z,
    input  logic     clear,  // force the result to zero
    output qr_word_t result
);

  typedef logic signed [QR_GAIN_LO_W-1:0] low_t;
  typedef logic signed [QR_GAIN_HI_W-1:0] high_t;
  typedef logic signed [QR_GAIN_SUM_W-1:0] sum_t;

  low_t  z_low;
  high_t z_high;
  low_t  low_q;
  high_t high_q;
  sum_t  sum;

  assign z_low  = low_t'(z);
  assign z_high = high_t'(z);

  // low terms 1 + 4 - 16 - 128, high terms (-1 + 8 + 32) * 2^10
  always_ff @(posedge clk) begin
    low_q  <= z_low + (z_low <<< 2) - (z_low <<< 4) - (z_low <<< 7);
    high_q <= (z_high <<< 3) + (z_high <<< 5) - z_high;
  end

  assign sum = sum_t'(low_q >>> QR_GAIN_SPLIT) + sum_t'(high_q);

  always_ff @(posedge clk) begin
    result <= clear ? '0 : qr_word_t'(sum >>> (16 - QR_GAIN_SPLIT));
  end

endmodule
