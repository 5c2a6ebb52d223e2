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

  // Column norm of the working matrix at the input of every step. A column
  // of 2 QR_ROWS saturated parts has norm sqrt(2 QR_ROWS) * RANGE_SORTED, and
  // we allow a sixteenth more for the drift of the steps.
  localparam longint RANGE_NORM = (range_isqrt(2 * QR_ROWS * 4096) + 1) * RANGE_SORTED * 17
                                / (64 * 16);

  // largest value of a working word
  localparam longint RANGE_WORD = (longint'(1) << (QR_W - 1)) - 1;

  // Bound of the pair norm after the pre-rotation and the first n
  // iterations, which also bounds each word. An iteration of shift s grows
  // the norm by sqrt(1 + 4^-s), and the floor of each shifted word adds less
  // than 1 to each word, so less than 2 to the norm.
  function automatic longint range_after(input int unsigned iterations);
    longint bound;
    longint square;
    bound = RANGE_NORM;
    for (int unsigned shift = 0; shift < iterations; shift++) begin
      square = bound * bound;
      square = square + ((square + (longint'(1) << (2 * shift)) - 1) >>> (2 * shift));
      bound  = range_isqrt(square) + 3;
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
    return longint'(pair.u) * longint'(pair.u) + longint'(pair.v) * longint'(pair.v)
        <= bound * bound;
  endfunction

endpackage
