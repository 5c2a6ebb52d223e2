// Word bounds of the QR's CORDIC chain, shared by its range checkers
package bb_cordic_range_pkg;

  import bb_qr_pkg::*;

  localparam int unsigned RANGE_ITERS = 16;

  // scaled column word, saturated to QR_A_W bits
  localparam longint RANGE_A = longint'(1) << (QR_A_W - 1);

  // the same word in the working matrix
  localparam longint RANGE_SORTED = RANGE_A << QR_GUARD;

  // Column norm of the working matrix at the input of every step. It holds
  // sqrt(8) * RANGE_SORTED and the drift of eight steps with room to spare.
  localparam longint RANGE_NORM = 3 * RANGE_SORTED;

  // largest value of a working word
  localparam longint RANGE_WORD = (longint'(1) << (QR_W - 1)) - 1;

  // Box bound after the pre-rotation and the first n iterations. An
  // iteration of shift s adds at most ceil(bound / 2^s) to either word.
  function automatic longint range_after(input int unsigned iterations);
    longint bound;
    bound = RANGE_NORM;
    for (int unsigned shift = 0; shift < iterations; shift++) begin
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

endpackage
