// CORDIC vectoring direction generator.
//
// We run the vectoring one iteration ahead of the rotation cells, so the two
// directions a rotation stage needs are known one cycle before it runs. Each
// rotation cell registers its own copy from dir_next, which keeps the fanout
// of these bits off the two-iteration paths. Stage 0 takes its pre-rotation
// and first direction straight from the input signs on the lead cycle, and
// from a held copy on the trail cycle.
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

  qr_pair_t start;
  qr_pair_t start_pre;
  qr_pair_t stage0;
  qr_pair_t state_q[1:LAST-1];
  qr_dir_t dir0_live;
  qr_dir_t dir0_q;

  // stage 0: pre-rotation and iteration 0
  // After either pre-rotation y keeps its sign test, so d[0] is (y >= 0).
  assign dir0_live.pos = x[QR_W-1] & ~y[QR_W-1];
  assign dir0_live.neg = x[QR_W-1] & y[QR_W-1];
  assign dir0_live.d = {1'b0, ~y[QR_W-1]};

  assign start.u = x;
  assign start.v = y;
  assign start_pre = qr_pre(start, dir0_live.pos, dir0_live.neg);
  assign stage0 = qr_iter(start_pre, 0, dir0_live.d[0]);

  always_ff @(posedge clk) begin
    if (lead[0]) begin
      dir0_q     <= dir0_live;
      state_q[1] <= stage0;
    end
  end

  assign dir0        = lead[0] ? dir0_live : dir0_q;
  assign dir_next[1] = {1'b0, ~stage0.v[QR_W-1]};

  // stages 1 .. LAST-1: iterations 2s-1 and 2s
  for (genvar s = 1; s < LAST; s++) begin : g_stage
    qr_pair_t first;
    logic     d_second;

    assign first    = qr_iter(state_q[s], 2 * s - 1, ~state_q[s].v[QR_W-1]);
    assign d_second = ~first.v[QR_W-1];

    if (s < LAST - 1) begin : g_hold
      qr_pair_t second;

      assign second        = qr_iter(first, 2 * s, d_second);
      assign dir_next[s+1] = {~second.v[QR_W-1], d_second};

      always_ff @(posedge clk) begin
        if (lead[s]) state_q[s+1] <= second;
      end
    end else begin : g_end
      // the last stage needs only the sign of y
      qr_word_t second_v;

      assign second_v      = d_second ? first.v - (first.u >>> (2 * s))
                                      : first.v + (first.u >>> (2 * s));
      assign dir_next[s+1] = {~second_v[QR_W-1], d_second};
    end
  end

`ifndef SYNTHESIS
  // a lead cycle is never followed by another at the same stage
  for (genvar s = 0; s < QR_STAGES; s++) begin : g_assert
    a_lead_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) lead[s] |=> !lead[s]);
  end

  // no word leaves the working-word range
  logic pre_fits0;
  logic iter_fits0;

  assign pre_fits0  = qr_pre_fits(start, dir0_live.pos, dir0_live.neg);
  assign iter_fits0 = qr_iter_fits(start_pre, 0, dir0_live.d[0]);

  a_range_stage0 :
  assert property (@(posedge clk) disable iff (!rst_n) lead[0] |-> pre_fits0 && iter_fits0);

  for (genvar s = 1; s < LAST; s++) begin : g_assert_range
    logic first_fits;
    logic second_fits;

    assign first_fits  = qr_iter_fits(state_q[s], 2 * s - 1, ~state_q[s].v[QR_W-1]);
    assign second_fits = qr_iter_fits(g_stage[s].first, 2 * s, g_stage[s].d_second);

    a_range :
    assert property (@(posedge clk) disable iff (!rst_n) lead[s] |-> first_fits && second_fits);
  end
`endif

endmodule
