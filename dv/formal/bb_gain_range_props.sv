// Exact result and word bound of one gain correction
module bb_gain_range_props
  import bb_qr_pkg::*;
  import bb_cordic_range_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     valid,  // z holds a rotated word
    input qr_word_t z,
    input logic     clear,
    input qr_word_t result
);

  // floor(z * 39797 / 2^16), with 39797 = 39 * 2^10 - 139 so that a proof
  // meets two small products
  localparam int HIGH_FACTOR = 39;
  localparam int LOW_FACTOR = -139;

  if (HIGH_FACTOR * 1024 + LOW_FACTOR != 39797) begin : g_factor_check
    $error("gain factors do not make 39797");
  end

  function automatic qr_word_t corrected(input qr_word_t word);
    longint product;
    product = (longint'(word) * HIGH_FACTOR <<< 10) + longint'(word) * LOW_FACTOR;
    return qr_word_t'(product >>> 16);
  endfunction

  // The expected word follows the unit's own pipeline, so a proof compares
  // registers and meets each product once.
  logic [1:0] valid_q;
  qr_word_t   expected_q1;
  qr_word_t   expected_q2;

`ifdef FORMAL
  // The proof starts without a reset, and a free pipeline would claim a word
  // that its first cycles never saw.
  initial valid_q = '0;
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid};
    end
  end

  always_ff @(posedge clk) begin
    expected_q1 <= corrected(z);
    expected_q2 <= clear ? '0 : expected_q1;
  end

  a_in :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !valid || range_within(z, RANGE_ROTATED));

  a_out :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !valid_q[1] || (result == expected_q2 && range_within(result, RANGE_GAIN)));

endmodule
