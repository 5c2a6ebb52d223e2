// Vectoring stages of the CORDIC unit against the arithmetic of bb_qr_pkg
module bb_cordic_vec_props
  import bb_qr_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input qr_word_t                       x,
    input qr_word_t                       y,
    // lead of the last stage, d[1] of stage 0 and of one-iteration stages unused
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [QR_STAGES-1:0]       lead,
    input qr_dir_t                        dir0,
    input logic     [QR_STAGES-1:1][1:0]  dir_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input qr_pair_t                       stage0,
    input qr_pair_t [QR_STAGES-2:1]       state,
    input qr_pair_t [QR_STAGES-3:1]       result
);

  localparam int unsigned LAST = QR_STAGES - 1;

  // stage 0 reference: quadrant, pre-rotation and iteration 0
  qr_pair_t start;
  qr_pair_t pre;
  qr_pair_t iter0;
  logic     pos;
  logic     neg;
  logic     d0;
  logic     d1;
  logic     stage0_fits;

  assign start.u = x;
  assign start.v = y;
  assign pos     = x < 0 && y >= 0;
  assign neg     = x < 0 && y < 0;
  assign pre     = qr_pre(start, pos, neg);
  assign d0      = pre.v >= 0;
  assign iter0   = qr_iter(pre, 0, d0);
  assign d1      = iter0.v >= 0;

  assign stage0_fits = qr_pre_fits(start, pos, neg) && qr_iter_fits(pre, 0, d0);

  // lead-cycle reference of dir0, held for the trail cycle
  logic lead0_q;
  logic fits0_q;
  logic pos_q;
  logic neg_q;
  logic d0_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead0_q <= 1'b0;
    end else begin
      lead0_q <= lead[0];
    end
  end

  always_ff @(posedge clk) begin
    if (lead[0]) begin
      fits0_q <= stage0_fits;
      pos_q   <= pos;
      neg_q   <= neg;
      d0_q    <= d0;
    end
  end

  for (genvar s = 0; s < LAST; s++) begin : g_stage
    if (s == 0) begin : g_pre
      a_dir :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(lead[0] && stage0_fits)
                       || (dir0.pos == pos && dir0.neg == neg && dir0.d[0] == d0
                           && dir_next[1][0] == d1));

      a_u :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(lead[0] && stage0_fits) || stage0.u == iter0.u);

      a_v :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(lead[0] && stage0_fits) || stage0.v == iter0.v);

      // The trail cycle is the one after a lead that no new lead follows,
      // as a_lead_spacing of the unit asserts. The free lead of the proof
      // would otherwise restart stage 0 on it.
      a_trail :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(lead0_q && !lead[0] && fits0_q)
                       || (dir0.pos == pos_q && dir0.neg == neg_q && dir0.d[0] == d0_q));
    end else begin : g_later
      localparam int unsigned SHIFT = qr_rot_first(s + 1) - 1;
      localparam int unsigned COUNT = qr_rot_count(s + 1);

      qr_pair_t   first;
      /* verilator lint_off UNUSEDSIGNAL */  // u unused in the last stage
      qr_pair_t   expected;
      /* verilator lint_on UNUSEDSIGNAL */
      logic       d_first;
      logic       d_second;
      logic [1:0] dir_expected;
      logic       fits;

      assign d_first  = state[s].v >= 0;
      assign first    = qr_iter(state[s], SHIFT, d_first);
      assign d_second = first.v >= 0;

      if (COUNT == 2) begin : g_two
        assign expected     = qr_iter(first, SHIFT + 1, d_second);
        assign dir_expected = {expected.v >= 0, d_second};
        assign fits         = qr_iter_fits(state[s], SHIFT, d_first)
                           && qr_iter_fits(first, SHIFT + 1, d_second);
      end else begin : g_one
        assign expected     = first;
        assign dir_expected = {1'b0, d_second};
        assign fits         = qr_iter_fits(state[s], SHIFT, d_first);
      end

      // only the bits the rotation stage reads
      a_dir :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(lead[s] && fits)
                       || dir_next[s+1][COUNT-1:0] == dir_expected[COUNT-1:0]);

      // the last stage hands on its directions only
      if (s < LAST - 1) begin : g_word
        a_u :
        assert property (@(posedge clk) disable iff (!rst_n)
                         !(lead[s] && fits) || result[s].u == expected.u);

        a_v :
        assert property (@(posedge clk) disable iff (!rst_n)
                         !(lead[s] && fits) || result[s].v == expected.v);
      end
    end
  end

endmodule
