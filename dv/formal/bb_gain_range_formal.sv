// Gain correction under proof, with every input free
module bb_gain_range_formal
  import bb_qr_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     valid,
    input qr_word_t z,
    input logic     clear
);

  qr_word_t result;

  bb_cordic_gain u_gain (
      .clk   (clk),
      .z     (z),
      .clear (clear),
      .result(result)
  );

  bb_gain_range_props u_gain_range (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (valid),
      .z     (z),
      .clear (clear),
      .result(result)
  );

endmodule
