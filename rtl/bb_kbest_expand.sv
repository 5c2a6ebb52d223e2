// Expands one parent into its Schnorr-Euchner children with their metrics.
// The slice compares b against r times every integer threshold, finds the
// nearest point and the zigzag direction, and lists the children in order.
// Three more stages form the residual, its square and the new metrics, so a
// child leaves four cycles after its parent entered.
module bb_kbest_expand
  import bb_pkg::*;
  import bb_kbest_pkg::*;
#(
    parameter bb_cfg_t CFG    = BB_CFG_PRODUCT,
    parameter type     cand_t = bb_kbest_cand_t
) (
    input  logic                                            clk,
    // slice stage
    input  logic                                            in_valid,
    input  logic           [$clog2(CFG.k)-1:0]              in_parent,
    input  logic signed    [     BB_RES_W-1:0]              in_b,
    input  logic           [  BB_METRIC_W-1:0]              in_c,
    input  logic           [  BB_METRIC_W-1:0]              in_a,
    input  logic           [              2:0]              in_bits,       // bits per axis
    input  logic                                            in_zero_diag,
    input  logic                                            in_pass,
    input  bb_kbest_mult_t [    KB_POINTS-1:0]              in_thresh,     // r * i
    // residual stage
    input  bb_kbest_mult_t [       KB_ODD-1:0]              res_odd,       // r * (2o + 1)
    input  logic           [    KB_POINTS-1:0][KB_PI_W-1:0] res_pi,
    input  logic           [              2:0]              res_scale,
    // metric stage
    input  logic                                            met_linf,
    output cand_t          [   CFG.window-1:0]              out_cand
);

  localparam int unsigned Children = CFG.window;
  localparam int unsigned ParentW = $clog2(CFG.k);
  localparam int unsigned Thresh = 2 * KB_POINTS - 1;
  localparam int unsigned CountW = $clog2(Thresh + 1);
  localparam int unsigned CmpW = KB_THRESH_W + 2;
  localparam int unsigned ResW = KB_THRESH_W + 2;
  localparam int unsigned IdxW = BB_PAM_IDX_W;
  localparam int unsigned OddW = $clog2(KB_ODD);
  localparam int unsigned QW = 16;  // square input
  localparam int unsigned QShift = 2;  // q drops two fraction bits of e
  localparam logic [ResW-1:0] QMax = ResW'({QW{1'b1}});

  // ---------------------------------------------------------------- slice
  logic [  IdxW:0] points;
  logic [IdxW-1:0] half;
  logic [IdxW-1:0] index_mask;

  always_comb begin
    points     = (IdxW + 1)'(1) << in_bits;
    half       = IdxW'(points >> 1);
    index_mask = IdxW'(points - 1'b1);
  end

  // Thermometer of b > r * t for t = -(KB_POINTS - 1) .. KB_POINTS - 1. The
  // thresholds at and beyond the outer points of the row's modulation are
  // forced, which clamps the nearest point to the axis without a compare.
  logic [Thresh-1:0] above;

  always_comb begin
    logic signed [CmpW-1:0] b_ext;
    b_ext = CmpW'(in_b);
    for (int i = 0; i < KB_POINTS - 1; i++) begin
      above[KB_POINTS-2-i] = in_thresh[i+1].beyond ||
          (b_ext + $signed({2'b00, in_thresh[i+1].value})) > 0;
      if (IdxW'(i + 1) >= index_mask) above[KB_POINTS-2-i] = 1'b1;
    end
    for (int i = 0; i < KB_POINTS; i++) begin
      above[KB_POINTS-1+i] = !in_thresh[i].beyond && b_ext > $signed({2'b00, in_thresh[i].value});
      if (IdxW'(i) >= index_mask) above[KB_POINTS-1+i] = 1'b0;
    end
  end

  // thermometer to binary, ones fill from the bottom
  logic [CountW-1:0] count;

  always_comb begin
    logic [Thresh:0] fill;
    fill  = {1'b0, above};
    count = '0;
    for (int bit_index = 0; bit_index < CountW; bit_index++) begin
      for (int base = 0; base < (1 << CountW); base += (2 << bit_index)) begin
        if (fill[base+(1<<bit_index)-1] && !fill[base+(2<<bit_index)-1]) count[bit_index] = 1'b1;
      end
    end
  end

  // Nearest point as an offset from the centre of the axis, lower on a tie.
  // A point offset u (-half .. half - 1) has PAM index u + half, which is u
  // with bit m - 1 inverted in m bits, and |s| = 2 * (u < 0 ? ~u : u) + 1.
  // The count's upper bits are the even thresholds below b and its lowest bit
  // tells on which side of the nearest point b lies.
  logic [IdxW-1:0] centre;
  logic            dir_up;
  logic [OddW-1:0] short_room;
  logic            long_up;

  always_comb begin
    centre     = {!count[CountW-1], count[CountW-2:1]};
    dir_up     = count[0];
    short_room = OddW'((half - 1'b1) & (centre[IdxW-1] ? centre : ~centre));
    long_up    = centre[IdxW-1];
  end

  // Children in nearest-first order: a zigzag about the nearest point while
  // both sides have room, then on along the long side from the edge point.
  logic [Children-1:0][IdxW-1:0] child_u;
  logic [Children-1:0][IdxW-1:0] child_p;
  logic [Children-1:0]           child_valid;
  logic [Children-1:0]           child_neg;
  logic [Children-1:0][OddW-1:0] child_odd;

  always_comb begin
    for (int j = 0; j < Children; j++) begin
      logic [IdxW-1:0] step;
      logic            zig_up;
      step   = IdxW'((j + 1) >> 1);
      zig_up = (j % 2 == 1) ? dir_up : !dir_up;
      if (IdxW'(j) <= {short_room, 1'b0}) begin
        child_u[j] = zig_up ? centre + step : centre - step;
      end else begin
        child_u[j] = long_up ? IdxW'(j) - half : half - 1'b1 - IdxW'(j);
      end
      if (j == 0 && in_zero_diag) child_u[j] = '0;
      if (j == 0 && in_pass) child_u[j] = -half;
      child_p[j] = (child_u[j] & index_mask) ^ half;
      child_neg[j] = child_u[j][IdxW-1];
      child_odd[j] = child_u[j][OddW-1:0] ^ {OddW{child_neg[j]}};
      child_valid[j] = in_valid && ((IdxW + 1)'(j) < points) && (j == 0 || !(in_zero_diag || in_pass));
    end
  end

  logic        [    ParentW-1:0]           s1_parent;
  logic signed [   BB_RES_W-1:0]           s1_b;
  logic        [BB_METRIC_W-1:0]           s1_c;
  logic        [BB_METRIC_W-1:0]           s1_a;
  logic                                    s1_quiet;
  logic                                    s1_no_prior;
  logic        [   Children-1:0][IdxW-1:0] s1_p;
  logic        [   Children-1:0]           s1_valid;
  logic        [   Children-1:0]           s1_neg;
  logic        [   Children-1:0][OddW-1:0] s1_odd;

  always_ff @(posedge clk) begin
    s1_parent   <= in_parent;
    s1_b        <= in_b;
    s1_c        <= in_c;
    s1_a        <= in_a;
    s1_quiet    <= in_pass;
    s1_no_prior <= in_pass || in_zero_diag;
    s1_p        <= child_p;
    s1_valid    <= child_valid;
    s1_neg      <= child_neg;
    s1_odd      <= child_odd;
  end

  // ---------------------------------------------------------------- residual
  logic [Children-1:0][         QW-1:0] q;
  logic [Children-1:0][BB_METRIC_W-1:0] a_new;

  always_comb begin
    logic signed [ResW-1:0] b_ext;
    b_ext = ResW'(s1_b);
    for (int j = 0; j < Children; j++) begin
      logic signed [       ResW-1:0] prod;
      logic signed [       ResW-1:0] e_pos;
      logic signed [       ResW-1:0] e_neg;
      logic        [       ResW-1:0] e_abs;
      logic        [       ResW-1:0] q_full;
      logic        [BB_METRIC_W-1:0] prior;
      prod   = $signed({2'b00, res_odd[s1_odd[j]].value});
      e_pos  = s1_neg[j] ? b_ext + prod : b_ext - prod;
      e_neg  = s1_neg[j] ? -b_ext - prod : prod - b_ext;
      e_abs  = e_pos[ResW-1] ? e_neg : e_pos;
      q_full = e_abs >> QShift;
      if (s1_quiet) q[j] = '0;
      else if (res_odd[s1_odd[j]].beyond || q_full > QMax) q[j] = '1;
      else q[j] = q_full[QW-1:0];
      prior = s1_no_prior ? '0 : BB_METRIC_W'(res_pi[s1_p[j]]) << res_scale;
      a_new[j] = bb_kbest_usat20({2'b00, s1_a} + {2'b00, prior});
    end
  end

  logic [    ParentW-1:0]                  s2_parent;
  logic [BB_METRIC_W-1:0]                  s2_c;
  logic [   Children-1:0][       IdxW-1:0] s2_p;
  logic [   Children-1:0]                  s2_valid;
  logic [   Children-1:0][         QW-1:0] s2_q;
  logic [   Children-1:0][BB_METRIC_W-1:0] s2_a;

  always_ff @(posedge clk) begin
    s2_parent <= s1_parent;
    s2_c      <= s1_c;
    s2_p      <= s1_p;
    s2_valid  <= s1_valid;
    s2_q      <= q;
    s2_a      <= a_new;
  end

  // ---------------------------------------------------------------- square
  logic [Children-1:0][BB_METRIC_W-1:0] dc;
  logic [Children-1:0][  BB_METRIC_W:0] ca;

  always_comb begin
    for (int j = 0; j < Children; j++) begin
      logic [2*QW-1:0] square;
      square = (2 * QW)'(s2_q[j]) * (2 * QW)'(s2_q[j]);
      dc[j]  = BB_METRIC_W'(square >> 12);
      ca[j]  = {1'b0, s2_c} + {1'b0, s2_a[j]};
    end
  end

  logic [    ParentW-1:0]                  s3_parent;
  logic [BB_METRIC_W-1:0]                  s3_c;
  logic [   Children-1:0][       IdxW-1:0] s3_p;
  logic [   Children-1:0]                  s3_valid;
  logic [   Children-1:0][BB_METRIC_W-1:0] s3_a;
  logic [   Children-1:0][BB_METRIC_W-1:0] s3_dc;
  logic [   Children-1:0][  BB_METRIC_W:0] s3_ca;

  always_ff @(posedge clk) begin
    s3_parent <= s2_parent;
    s3_c      <= s2_c;
    s3_p      <= s2_p;
    s3_valid  <= s2_valid;
    s3_a      <= s2_a;
    s3_dc     <= dc;
    s3_ca     <= ca;
  end

  // ---------------------------------------------------------------- metric
  // With l2, usat20(usat20(c + dc) + a') equals usat20(c + a' + dc) because
  // a' is never negative, so the key is one add after the square.
  cand_t [Children-1:0] cand;

  always_comb begin
    for (int j = 0; j < Children; j++) begin
      logic [BB_METRIC_W-1:0] key_l2;
      logic [BB_METRIC_W-1:0] key_own;
      logic [BB_METRIC_W-1:0] key_dc;
      key_l2          = bb_kbest_usat20({1'b0, s3_ca[j]} + {2'b00, s3_dc[j]});
      key_own         = bb_kbest_usat20({1'b0, s3_ca[j]});
      key_dc          = bb_kbest_usat20({2'b00, s3_dc[j]} + {2'b00, s3_a[j]});
      cand[j].invalid = !s3_valid[j];
      cand[j].parent  = s3_parent;
      cand[j].symbol  = s3_p[j];
      cand[j].a       = s3_a[j];
      if (met_linf) begin
        cand[j].c   = (s3_dc[j] > s3_c) ? s3_dc[j] : s3_c;
        cand[j].key = (key_dc > key_own) ? key_dc : key_own;
      end else begin
        cand[j].c   = bb_kbest_usat20({2'b00, s3_c} + {2'b00, s3_dc[j]});
        cand[j].key = key_l2;
      end

      // missing children sort last and equal, so every list stays ordered
      if (!s3_valid[j]) begin
        cand[j].key = '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_cand <= cand;
  end

`ifndef SYNTHESIS
  // The unit has no reset, so each check follows one parent from the input
  // to its children four cycles later and holds from any start state.
  // The checks read a delayed copy of the input instead of a ##4 sequence,
  // because Verilator evaluates every step of such a sequence in every cycle
  // for every child, which was a quarter of the run time of the top-level
  // bench. check_live keeps them off until the copy has filled.
  localparam int unsigned Stages = 4;

  logic [Stages-1:0][BB_METRIC_W-1:0] check_c;
  logic [Stages-1:0][BB_METRIC_W-1:0] check_a;
  logic [Stages-1:0]                  check_valid;
  logic [Stages-1:0]                  check_live;

  // started by an initial block, so kept out of the always_ff
  initial check_live = '0;
  always @(posedge clk) check_live <= {check_live[Stages-2:0], 1'b1};

  always_ff @(posedge clk) begin
    check_c     <= {check_c[Stages-2:0], in_c};
    check_a     <= {check_a[Stages-2:0], in_a};
    check_valid <= {check_valid[Stages-2:0], in_valid};
  end

  // metrics never decrease from parent to child
  for (genvar j = 0; j < Children; j++) begin : g_monotone
    assert property (@(posedge clk) check_live[Stages-1] && check_valid[Stages-1]
                     |-> out_cand[j].invalid || out_cand[j].c >= check_c[Stages-1])
    else $error("child channel metric below its parent");
    assert property (@(posedge clk) check_live[Stages-1] && check_valid[Stages-1]
                     |-> out_cand[j].invalid || out_cand[j].a >= check_a[Stages-1])
    else $error("child a-priori metric below its parent");
    assert property (@(posedge clk) check_live[Stages-1] && !check_valid[Stages-1]
                     |-> out_cand[j].invalid)
    else $error("child of an invalid parent");
  end

  // a valid parent always has its first child
  assert property (@(posedge clk) check_live[Stages-1] && check_valid[Stages-1]
                   |-> !out_cand[0].invalid)
  else $error("valid parent without children");
`endif

endmodule
