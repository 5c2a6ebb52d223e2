// CORDIC vectoring direction generator.
//
// We run the vectoring one iteration ahead of the rotation cells, so the
// directions a rotation stage needs are known one cycle before it runs. Each
// rotation cell registers its own copy from dir_next, which keeps the fanout
// of these bits off the stage paths. Stage 0 takes its pre-rotation and first
// direction straight from the input signs on the lead cycle, and from a held
// copy on the trail cycle. Every later stage runs as many iterations as the
// rotation stage after it, one or two (qr_rot_count). To keep one
// carry-propagate add per path, a two-iteration stage forms its second
// iteration for both second directions as one sum of shifted stage inputs,
// and the sign of the first iteration only picks one of the two. All of it is
// formed for either sign of the stage input, which picks last.
module bb_cordic_vec
  import bb_qr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic     [QR_STAGES-1:0]      lead,     // lead cycle at each stage input
    input  qr_word_t                      x,
    input  qr_word_t                      y,
    output qr_dir_t                       dir0,     // rotation stage 0
    output logic     [QR_STAGES-1:1][1:0] dir_next  // rotation stage s, one cycle ahead
);

  localparam int unsigned LAST = QR_STAGES - 1;

  // room for a word scaled up by the second shift
  typedef logic signed [2*QR_W-1:0] wide_t;

  // Iterations shift and shift + 1 of a stage for a given second direction,
  // the first being the sign of pair.v. Each word comes out as the top of one
  // sum, shift + 1 bits wider than a word, in which the other word of the
  // first iteration enters unshifted, so the carry out of its low bits rounds
  // the shifted word down as >>> does. A subtracted word enters as its
  // complement plus one. This equals two calls of qr_iter as long as the
  // first iteration does not wrap, which a_range asserts.
  function automatic qr_pair_t two_iterations(input qr_pair_t pair, input int unsigned shift,
                                              input logic v_negative, input logic d_second);
    qr_pair_t result;
    logic     d_first;
    logic     u_subtract;
    logic     u_low_bit;
    logic     v_low_bit;
    qr_word_t u_addend;
    qr_word_t v_addend;
    wide_t    u_mask;
    wide_t    v_mask;
    wide_t    u_sum;
    wide_t    v_sum;

    // first iteration: u + u_addend + v_negative and v + v_addend + d_first
    d_first    = ~v_negative;
    u_addend   = qr_word_t'(pair.v ^ {QR_W{v_negative}}) >>> shift;
    v_addend   = qr_word_t'(pair.u ^ {QR_W{d_first}}) >>> shift;

    // second iteration, complemented where it subtracts
    u_subtract = ~d_second;
    u_mask     = {(2 * QR_W) {u_subtract}};
    v_mask     = {(2 * QR_W) {d_second}};
    u_low_bit  = d_first ^ u_subtract;
    v_low_bit  = v_negative ^ d_second;

    u_sum = (wide_t'(pair.u) <<< (shift + 1)) + (wide_t'(u_addend) <<< (shift + 1))
          + (wide_t'(v_negative) <<< (shift + 1)) + (wide_t'(u_subtract) <<< (shift + 1))
          + (wide_t'(pair.v) ^ u_mask) + (wide_t'(v_addend) ^ u_mask) + wide_t'(u_low_bit);
    v_sum = (wide_t'(pair.v) <<< (shift + 1)) + (wide_t'(v_addend) <<< (shift + 1))
          + (wide_t'(d_first) <<< (shift + 1)) + (wide_t'(d_second) <<< (shift + 1))
          + (wide_t'(pair.u) ^ v_mask) + (wide_t'(u_addend) ^ v_mask) + wide_t'(v_low_bit);

    result.u = qr_word_t'(u_sum >>> (shift + 1));
    result.v = qr_word_t'(v_sum >>> (shift + 1));
    return result;
  endfunction

  // sign of v after the first iteration, for a given sign of pair.v
  function automatic logic first_v_negative(input qr_pair_t pair, input int unsigned shift,
                                            input logic v_negative);
    /* verilator lint_off UNUSEDSIGNAL */  // u has no reader
    qr_pair_t result;
    /* verilator lint_on UNUSEDSIGNAL */
    result = qr_iter(pair, shift, ~v_negative);
    return result.v[QR_W-1];
  endfunction

  // sign of v after two_iterations, for the last stage
  function automatic logic two_iterations_negative(input qr_pair_t pair, input int unsigned shift,
                                                   input logic v_negative, input logic d_second);
    /* verilator lint_off UNUSEDSIGNAL */  // u has no reader
    qr_pair_t result;
    /* verilator lint_on UNUSEDSIGNAL */
    result = two_iterations(pair, shift, v_negative, d_second);
    return result.v[QR_W-1];
  endfunction

  qr_pair_t start;
  qr_pair_t stage0;
  qr_pair_t state_q[1:LAST-1];
  qr_dir_t dir0_live;
  qr_dir_t dir0_q;
  logic x_negative;
  logic y_negative;
  logic y_positive;

  // stage 0: pre-rotation and iteration 0
  // After either pre-rotation y keeps its sign test, so d[0] is (y >= 0).
  assign x_negative = x[QR_W-1];
  assign y_negative = y[QR_W-1];
  assign y_positive = ~y_negative;

  assign dir0_live.pos = x_negative & ~y_negative;
  assign dir0_live.neg = x_negative & y_negative;
  assign dir0_live.d = {1'b0, ~y_negative};

  assign start.u = x;
  assign start.v = y;

  // Iteration 0 has no shift, so the pre-rotation folds into the operand
  // signs: u = |x| + |y| and v = +-x +- y, each one add.
  assign stage0.u = (x ^ {QR_W{x_negative}}) + (y ^ {QR_W{y_negative}})
                  + qr_word_t'(x_negative) + qr_word_t'(y_negative);
  assign stage0.v = (x ^ {QR_W{y_positive}}) + (y ^ {QR_W{x_negative}})
                  + qr_word_t'(y_positive) + qr_word_t'(x_negative);

  always_ff @(posedge clk) begin
    if (lead[0]) begin
      dir0_q     <= dir0_live;
      state_q[1] <= stage0;
    end
  end

  assign dir0        = lead[0] ? dir0_live : dir0_q;
  assign dir_next[1] = {1'b0, ~stage0.v[QR_W-1]};

  // stages 1 .. LAST-1, one iteration ahead of rotation stage s + 1
  for (genvar s = 1; s < LAST; s++) begin : g_stage
    localparam int unsigned SHIFT = qr_rot_first(s + 1) - 1;
    localparam int unsigned COUNT = qr_rot_count(s + 1);
    localparam bit HOLD = s < LAST - 1;  // the last stage hands on signs only

    qr_pair_t first;
    logic     d_after;
    /* verilator lint_off UNUSEDSIGNAL */  // the last stage's word has no reader
    qr_pair_t result;
    /* verilator lint_on UNUSEDSIGNAL */

    // a two-iteration stage reads this word in its checks only
    assign first = qr_iter(state_q[s], SHIFT, ~state_q[s].v[QR_W-1]);

    if (COUNT == 1) begin : g_one
      assign d_after       = ~first.v[QR_W-1];
      assign result        = first;
      assign dir_next[s+1] = {1'b0, d_after};
    end else if (HOLD) begin : g_two
      // Every candidate is formed for both signs of the stage input, so that
      // sign only picks among finished sums and never drives the adders.
      // Both candidates are kept as wires, because synthesis otherwise shares
      // one adder between them and moves the late choice in front of it.
      logic                        negative;
      logic     [1:0]              after;
      (* keep *) qr_pair_t [1:0]   second_pos;
      (* keep *) qr_pair_t [1:0]   second_neg;
      qr_pair_t [1:0]              picked;

      assign negative = state_q[s].v[QR_W-1];

      for (genvar n = 0; n < 2; n++) begin : g_sign
        assign after[n]      = ~first_v_negative(state_q[s], SHIFT, 1'(n));
        assign second_pos[n] = two_iterations(state_q[s], SHIFT, 1'(n), 1'b1);
        assign second_neg[n] = two_iterations(state_q[s], SHIFT, 1'(n), 1'b0);
        assign picked[n]     = after[n] ? second_pos[n] : second_neg[n];
      end

      assign d_after       = negative ? after[1] : after[0];
      assign result        = negative ? picked[1] : picked[0];
      assign dir_next[s+1] = {~result.v[QR_W-1], d_after};
    end else begin : g_two_end
      // Kept words would keep their u adders too, so the last stage keeps
      // the two signs alone, again for both signs of its input.
      logic                        negative;
      logic     [1:0]              after;
      (* keep *) logic [1:0]       pos_negative;
      (* keep *) logic [1:0]       neg_negative;
      logic     [1:0]              picked;

      assign negative = state_q[s].v[QR_W-1];

      for (genvar n = 0; n < 2; n++) begin : g_sign
        assign after[n]        = ~first_v_negative(state_q[s], SHIFT, 1'(n));
        assign pos_negative[n] = two_iterations_negative(state_q[s], SHIFT, 1'(n), 1'b1);
        assign neg_negative[n] = two_iterations_negative(state_q[s], SHIFT, 1'(n), 1'b0);
        assign picked[n]       = after[n] ? pos_negative[n] : neg_negative[n];
      end

      assign d_after       = negative ? after[1] : after[0];
      assign result        = '0;
      assign dir_next[s+1] = {~(negative ? picked[1] : picked[0]), d_after};
    end

    if (HOLD) begin : g_hold
      always_ff @(posedge clk) begin
        if (lead[s]) state_q[s+1] <= result;
      end
    end
  end

`ifndef SYNTHESIS
  // a lead cycle is never followed by another at the same stage
  for (genvar s = 0; s < QR_STAGES; s++) begin : g_assert
    a_lead_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) lead[s] |=> !lead[s]);
  end

  // no word leaves the working-word range
  qr_pair_t start_pre;
  logic pre_fits0;
  logic iter_fits0;

  assign start_pre  = qr_pre(start, dir0_live.pos, dir0_live.neg);
  assign pre_fits0  = qr_pre_fits(start, dir0_live.pos, dir0_live.neg);
  assign iter_fits0 = qr_iter_fits(start_pre, 0, dir0_live.d[0]);

  a_range_stage0 :
  assert property (@(posedge clk) disable iff (!rst_n) lead[0] |-> pre_fits0 && iter_fits0);

  for (genvar s = 1; s < LAST; s++) begin : g_assert_range
    localparam int unsigned SHIFT = qr_rot_first(s + 1) - 1;
    localparam int unsigned COUNT = qr_rot_count(s + 1);

    logic first_fits;
    logic second_fits;

    assign first_fits = qr_iter_fits(state_q[s], SHIFT, ~state_q[s].v[QR_W-1]);

    if (COUNT == 2) begin : g_two
      assign second_fits = qr_iter_fits(g_stage[s].first, SHIFT + 1, g_stage[s].d_after);
    end else begin : g_one
      assign second_fits = 1'b1;
    end

    a_range :
    assert property (@(posedge clk) disable iff (!rst_n) lead[s] |-> first_fits && second_fits);
  end

  // the merged sums against the reference iterations
  qr_pair_t stage0_ref;

  assign stage0_ref = qr_iter(start_pre, 0, dir0_live.d[0]);

  a_exact_stage0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead[0] |-> stage0 == stage0_ref && dir_next[1] == {1'b0, ~stage0_ref.v[QR_W-1]});

  for (genvar s = 1; s < LAST; s++) begin : g_assert_exact
    localparam int unsigned SHIFT = qr_rot_first(s + 1) - 1;
    localparam int unsigned COUNT = qr_rot_count(s + 1);

    qr_pair_t   first_ref;
    qr_pair_t   result_ref;
    logic [1:0] dir_ref;

    assign first_ref = qr_iter(state_q[s], SHIFT, ~state_q[s].v[QR_W-1]);

    if (COUNT == 2) begin : g_two
      assign result_ref = qr_iter(first_ref, SHIFT + 1, ~first_ref.v[QR_W-1]);
      assign dir_ref    = {~result_ref.v[QR_W-1], ~first_ref.v[QR_W-1]};
    end else begin : g_one
      assign result_ref = first_ref;
      assign dir_ref    = {1'b0, ~result_ref.v[QR_W-1]};
    end

    // the last stage hands on no word
    a_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        lead[s] |-> (s == LAST - 1 || g_stage[s].result == result_ref)
                    && dir_next[s+1] == dir_ref);
  end
`endif

endmodule
