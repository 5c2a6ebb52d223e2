// CORDIC rotation cell: pre-rotation, 16 iterations and gain correction.
//
// Stage 0 does the pre-rotation and iteration 0, stage 1 iteration 1, and
// every later stage two iterations, trailing the vectoring cell by one
// iteration. The cell takes a new pair every cycle. It keeps its own copy of
// the directions of each stage, loaded on the lead cycle one stage earlier
// and held through the trail cycle, so both halves of a matrix see them.
module bb_cordic_rot
  import bb_qr_pkg::*;
(
    input logic clk,
    input logic rst_n,  // the range checks only
    input logic [QR_STAGES-2:0] lead,
    input  logic     [QR_STAGES-1:0]      valid,     // lead or trail cycle, for the range checks      // lead cycle at the input of stages 0 .. 7
    input qr_pair_t in_pair,
    input qr_dir_t dir0,
    input logic [QR_STAGES-1:1][1:0] dir_next,
    input logic clear_u,  // zero the result, aligned with the gain stage
    input logic clear_v,
    output qr_pair_t out_pair
);

  qr_pair_t stage_q[1:QR_STAGES];

  for (genvar s = 0; s < QR_STAGES; s++) begin : g_stage
    localparam int unsigned FIRST = qr_rot_first(s);
    localparam int unsigned COUNT = qr_rot_count(s);

    logic     [COUNT-1:0] d;
    qr_pair_t             entry;
    qr_pair_t             first;
    qr_pair_t             result;

    if (s == 0) begin : g_pre
      assign d     = dir0.d[0];
      assign entry = qr_pre(in_pair, dir0.pos, dir0.neg);
    end else begin : g_plain
      logic [COUNT-1:0] d_q;

      always_ff @(posedge clk) begin
        if (lead[s-1]) d_q <= dir_next[s][COUNT-1:0];
      end

      assign d     = d_q;
      assign entry = stage_q[s];
    end

    assign first = qr_iter(entry, FIRST, d[0]);

    if (COUNT == 2) begin : g_two
      assign result = qr_iter(first, FIRST + 1, d[COUNT-1]);
    end else begin : g_one
      assign result = first;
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
  // no word leaves the working-word range
  for (genvar s = 0; s < QR_STAGES; s++) begin : g_assert
    localparam int unsigned FIRST = qr_rot_first(s);
    localparam int unsigned COUNT = qr_rot_count(s);

    logic first_fits;
    logic second_fits;

    assign first_fits = qr_iter_fits(g_stage[s].entry, FIRST, g_stage[s].d[0]);

    if (COUNT == 2) begin : g_two
      assign second_fits = qr_iter_fits(g_stage[s].first, FIRST + 1, g_stage[s].d[COUNT-1]);
    end else begin : g_one
      assign second_fits = 1'b1;
    end

    a_range :
    assert property (@(posedge clk) disable iff (!rst_n) valid[s] |-> first_fits && second_fits);
  end

  a_pre_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid[0] |-> qr_pre_fits(
      in_pair, dir0.pos, dir0.neg
  ));
`endif

endmodule
