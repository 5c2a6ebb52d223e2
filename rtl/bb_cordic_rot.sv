// CORDIC rotation cell: pre-rotation, 16 iterations and gain correction.
//
// Stage 0 does the pre-rotation and iteration 0, the next few stages one
// iteration each and the rest two (qr_rot_first and qr_rot_count), trailing
// the vectoring cell by one iteration. The cell takes a new pair every cycle.
// It keeps its own copy of the directions of each stage, loaded on the lead
// cycle one stage earlier and held through the trail cycle, so both halves of
// a matrix see them. Every stage sums all its terms at once and ends in one
// carry-propagate add per word, so no two word-wide carry chains follow each
// other in a cycle.
module bb_cordic_rot
  import bb_qr_pkg::*;
(
    input logic clk,
    input logic rst_n,  // the range checks only
    input logic [QR_STAGES-2:0] lead,  // lead cycle at the input of all stages but the last
    input logic [QR_STAGES-1:0] valid,  // lead or trail cycle, for the checks
    input qr_pair_t in_pair,
    input qr_dir_t dir0,
    input logic [QR_STAGES-1:1][1:0] dir_next,
    input logic clear_u,  // zero the result, aligned with the gain stage
    input logic clear_v,
    output qr_pair_t out_pair
);

  qr_pair_t stage_q[1:QR_STAGES];

  if (qr_rot_first(QR_STAGES - 1) + qr_rot_count(QR_STAGES - 1) != 16) begin : g_split_check
    $error("the rotation stages do not make 16 iterations");
  end

  for (genvar s = 0; s < QR_STAGES; s++) begin : g_stage
    localparam int unsigned FIRST = qr_rot_first(s);
    localparam int unsigned COUNT = qr_rot_count(s);

    logic     [COUNT-1:0] d;
    qr_pair_t             entry;
    qr_pair_t             result;

    if (s == 0) begin : g_pre
      assign d     = dir0.d[0];
      assign entry = in_pair;
    end else begin : g_plain
      // Each cell keeps its own copy. Synthesis would join the equal copies of
      // all cells of a step into one register, whose fan-out then sets the
      // stage's path.
      (* keep *) logic [COUNT-1:0] d_q;

      always_ff @(posedge clk) begin
        if (lead[s-1]) d_q <= dir_next[s][COUNT-1:0];
      end

      assign d     = d_q;
      assign entry = stage_q[s];
    end

    if (s == 0) begin : g_fold
      // pre-rotation folded into iteration 0
      logic     swap;
      logic     neg_u;
      logic     neg_v;
      logic     sub_u;
      logic     sub_v;
      qr_word_t base_u;
      qr_word_t base_v;

      assign swap   = dir0.pos | dir0.neg;
      assign neg_u  = dir0.neg & ~dir0.pos;
      assign neg_v  = dir0.pos;
      assign base_u = swap ? entry.v : entry.u;
      assign base_v = swap ? entry.u : entry.v;
      assign sub_u  = neg_v ^ ~d[0];
      assign sub_v  = neg_u ^ d[0];

      assign result.u = qr_flip(base_u, neg_u) + qr_flip(base_v, sub_u)
                      + QR_W'(neg_u) + QR_W'(sub_u);
      assign result.v = qr_flip(base_v, neg_v) + qr_flip(base_u, sub_v)
                      + QR_W'(neg_v) + QR_W'(sub_v);
    end else if (COUNT == 2) begin : g_two
      localparam int unsigned SECOND = FIRST + 1;

      // first iteration: u + add_u + !d[0] and v + add_v + d[0]
      qr_word_t        add_u;
      qr_word_t        add_v;
      logic [SECOND:0] low_u;
      logic [SECOND:0] low_v;
      logic            late_u;
      logic            late_v;

      assign add_u = qr_flip(entry.v >>> FIRST, ~d[0]);
      assign add_v = qr_flip(entry.u >>> FIRST, d[0]);

      // The second iteration shifts the first one's words by SECOND, and
      // (x + y + c) >>> SECOND is (x >>> SECOND) + (y >>> SECOND) plus the
      // carry out of the low SECOND bits, as long as the first iteration
      // stays in range (a_range). Only that carry needs its own short add,
      // and it enters the stage sum as a single bit.
      assign low_u = {1'b0, entry.u[SECOND-1:0]} + {1'b0, add_u[SECOND-1:0]}
                   + (SECOND + 1)'(!d[0]);
      assign low_v = {1'b0, entry.v[SECOND-1:0]} + {1'b0, add_v[SECOND-1:0]}
                   + (SECOND + 1)'(d[0]);

      // The carries are added, or subtracted as 1 - carry with the
      // complements of the second iteration.
      assign late_u = low_v[SECOND] ^ ~d[1];
      assign late_v = low_u[SECOND] ^ d[1];

      // Both iterations in one sum per word. The single bits are cast with
      // ! and not ~, because a size cast widens its operand before ~ applies.
      assign result.u = entry.u + add_u
                      + qr_flip(entry.v >>> SECOND, ~d[1]) + qr_flip(add_v >>> SECOND, ~d[1])
                      + QR_W'(!d[0]) + QR_W'(!d[1]) + QR_W'(late_u);
      assign result.v = entry.v + add_v
                      + qr_flip(entry.u >>> SECOND, d[1]) + qr_flip(add_u >>> SECOND, d[1])
                      + QR_W'(d[0]) + QR_W'(d[1]) + QR_W'(late_v);
    end else begin : g_one
      assign result = qr_iter(entry, FIRST, d[0]);
    end

    always_ff @(posedge clk) begin
      stage_q[s+1] <= result;
    end
  end

  // gain correction
  bb_cordic_gain u_gain_u (
      .clk   (clk),
      .z     (stage_q[QR_STAGES].u),
      .clear (clear_u),
      .result(out_pair.u)
  );

  bb_cordic_gain u_gain_v (
      .clk   (clk),
      .z     (stage_q[QR_STAGES].v),
      .clear (clear_v),
      .result(out_pair.v)
  );

`ifndef SYNTHESIS
  // every stage against its iterations one after the other, in range
  for (genvar s = 0; s < QR_STAGES; s++) begin : g_assert
    localparam int unsigned FIRST = qr_rot_first(s);
    localparam int unsigned COUNT = qr_rot_count(s);

    qr_pair_t start;
    qr_pair_t first;
    qr_pair_t expected;
    logic     first_fits;
    logic     second_fits;

    if (s == 0) begin : g_pre
      assign start = qr_pre(in_pair, dir0.pos, dir0.neg);
    end else begin : g_plain
      assign start = stage_q[s];
    end

    assign first      = qr_iter(start, FIRST, g_stage[s].d[0]);
    assign first_fits = qr_iter_fits(start, FIRST, g_stage[s].d[0]);

    if (COUNT == 2) begin : g_two
      assign expected    = qr_iter(first, FIRST + 1, g_stage[s].d[COUNT-1]);
      assign second_fits = qr_iter_fits(first, FIRST + 1, g_stage[s].d[COUNT-1]);
    end else begin : g_one
      assign expected    = first;
      assign second_fits = 1'b1;
    end

    a_range :
    assert property (@(posedge clk) disable iff (!rst_n) valid[s] |-> first_fits && second_fits);

    a_result :
    assert property (@(posedge clk) disable iff (!rst_n) valid[s] |-> g_stage[s].result == expected);
  end

  a_pre_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid[0] |-> qr_pre_fits(
      in_pair, dir0.pos, dir0.neg
  ));
`endif

endmodule
