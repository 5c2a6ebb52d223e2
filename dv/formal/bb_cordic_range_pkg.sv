// Word bounds of the QR's CORDIC chain, shared by its range checkers
package bb_cordic_range_pkg;

  import bb_qr_pkg::*;

  localparam int unsigned RANGE_ITERS = 16;

  // scaled column word, saturated to QR_A_W bits
  localparam longint RANGE_A = longint'(1) << (QR_A_W - 1);

  // the same word in the working matrix
  localparam longint RANGE_SORTED = RANGE_A << QR_GUARD;

  // floor(sqrt(value)) of a nonnegative value
  function automatic longint range_isqrt(input longint value);
    longint root;
    root = 0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      longint trial;
      trial = root | (longint'(1) << bit_index);
      if (trial * trial <= value) root = trial;
    end
    return root;
  endfunction

  // largest regularization entry D of an MMSE column (QPSK)
  localparam longint RANGE_D = 11585;

  // Column norm of the working matrix at the input of every step. A column
  // holds at most one real and one imaginary part per antenna, each within
  // RANGE_SORTED, and in MMSE mode one D entry. We allow a sixteenth more for
  // the drift of the steps.
  localparam longint RANGE_NORM = (range_isqrt(2 * bb_pkg::BB_ANTENNAS * RANGE_SORTED * RANGE_SORTED
                                               + RANGE_D * RANGE_D) + 1) * 17 / 16;

  // largest value of a working word
  localparam longint RANGE_WORD = (longint'(1) << (QR_W - 1)) - 1;

  // Bound of |u| + |v| of a pair at a cell's input. Both words belong to one
  // column, so the sum is at most sqrt(2) times the column norm.
  localparam longint RANGE_SUM = range_isqrt(2 * RANGE_NORM * RANGE_NORM) + 1;

  // Box bound after the pre-rotation and the first n iterations. Iteration 0
  // adds or subtracts the two words, so its bound is RANGE_SUM. Every later
  // iteration of shift s adds at most ceil(bound / 2^s) to either word.
  function automatic longint range_after(input int unsigned iterations);
    longint bound;
    if (iterations == 0) return RANGE_NORM;
    bound = RANGE_SUM;
    for (int unsigned shift = 1; shift < iterations; shift++) begin
      bound = bound + ((bound + (longint'(1) << shift) - 1) >>> shift);
    end
    return bound;
  endfunction

  localparam longint RANGE_ROTATED = range_after(RANGE_ITERS);

  // gain correction of RANGE_ROTATED, rounded up
  localparam longint RANGE_GAIN = (RANGE_ROTATED * 39797 + 65535) >>> 16;

  function automatic logic range_within(input qr_word_t word, input longint bound);
    return longint'(word) <= bound && longint'(word) >= -bound;
  endfunction

  function automatic logic range_pair_within(input qr_pair_t pair, input longint bound);
    return range_within(pair.u, bound) && range_within(pair.v, bound);
  endfunction

  // a cell's input pair: both words and their sum of magnitudes
  function automatic logic range_input_within(input qr_pair_t pair);
    longint u_size;
    longint v_size;
    u_size = (pair.u < 0) ? -longint'(pair.u) : longint'(pair.u);
    v_size = (pair.v < 0) ? -longint'(pair.v) : longint'(pair.v);
    return range_pair_within(pair, RANGE_NORM) && u_size + v_size <= RANGE_SUM;
  endfunction

endpackage
