// Word bounds of the vectoring unit's stages
module bb_vec_range_props
  import bb_qr_pkg::*;
  import bb_cordic_range_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    // the last stage's lead unused
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [QR_STAGES-1:0]       lead,
    /* verilator lint_on UNUSEDSIGNAL */
    input qr_word_t                       x,
    input qr_word_t                       y,
    input qr_pair_t                       stage0,
    // state of stage 0 and result of the last stage unused
    /* verilator lint_off UNUSEDSIGNAL */
    input qr_pair_t [QR_STAGES-2:0]       state,
    input qr_pair_t [QR_STAGES-2:0]       result
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned LAST = QR_STAGES - 1;

  // stage 0: pre-rotation and iteration 0 from the unit's inputs
  qr_pair_t start;
  logic     pos;
  logic     neg;
  qr_pair_t start_pre;

  assign start.u   = x;
  assign start.v   = y;
  assign pos       = x[QR_W-1] & ~y[QR_W-1];
  assign neg       = x[QR_W-1] & y[QR_W-1];
  assign start_pre = qr_pre(start, pos, neg);

  a_in0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !lead[0] || range_input_within(start));

  a_out0 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !lead[0] || (qr_pre_fits(start, pos, neg)
                            && qr_iter_fits(start_pre, 0, ~y[QR_W-1])
                            && range_pair_within(stage0, range_after(1))));

  // stages 1 .. LAST-1, one iteration ahead of rotation stage s + 1
  for (genvar s = 1; s < LAST; s++) begin : g_stage
    localparam int unsigned FIRST = qr_rot_first(s + 1) - 1;
    localparam int unsigned COUNT = qr_rot_count(s + 1);
    localparam longint IN_BOUND = range_after(FIRST);
    localparam longint OUT_BOUND = range_after(FIRST + COUNT);

    logic first_fits;
    logic second_fits;
    logic result_in;

    assign first_fits = qr_iter_fits(state[s], FIRST, ~state[s].v[QR_W-1]);

    if (COUNT == 2) begin : g_two
      qr_pair_t first;

      assign first       = qr_iter(state[s], FIRST, ~state[s].v[QR_W-1]);
      assign second_fits = qr_iter_fits(first, FIRST + 1, ~first.v[QR_W-1]);
    end else begin : g_one
      assign second_fits = 1'b1;
    end

    // the last stage keeps only a sign
    if (s < LAST - 1) begin : g_hold
      assign result_in = range_pair_within(result[s], OUT_BOUND);
    end else begin : g_end
      assign result_in = 1'b1;
    end

    a_in :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !lead[s] || range_pair_within(state[s], IN_BOUND));

    a_out :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !lead[s] || (first_fits && second_fits && result_in));
  end

endmodule
