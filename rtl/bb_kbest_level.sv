// One real row of the K-best search: expands K parents into up to K x window
// children and keeps the K best, sorted by key. A list arrives every second
// cycle. The first cycle builds the row's multiples of r, then the lower and
// the upper half of the parents follow each other through expansion, ranking
// and the merge rounds, and a last merge joins the halves while the residual
// update runs beside its compare. A small K needs fewer merge rounds, and a
// delay makes up the difference, so every build takes level_latency cycles.
// The row and every row-specific value arrive with the list, so all levels
// are the same module.
module bb_kbest_level
  import bb_pkg::*;
  import bb_kbest_pkg::*;
#(
    parameter bb_cfg_t CFG = BB_CFG_PRODUCT
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      phase,
    input  logic                      in_valid,
    input  bb_surv_t      [CFG.k-1:0] in_list,
    input  bb_kbest_ctx_t             in_ctx,
    output logic                      out_valid,
    output bb_surv_t      [CFG.k-1:0] out_list,
    output bb_surv_rec_t  [CFG.k-1:0] out_rec,
    output bb_kbest_ctx_t             out_ctx
);

  localparam int unsigned Latency = CFG.level_latency;
  localparam int unsigned K = CFG.k;
  localparam int unsigned Children = CFG.window;
  localparam int unsigned ParentW = $clog2(K);
  localparam int unsigned Half = K / 2;

  // ranking groups of one or two parents, then merge rounds down to one list
  localparam int unsigned GroupParents = (Half >= 2) ? 2 : 1;
  localparam int unsigned Groups = Half / GroupParents;
  localparam int unsigned GroupItems = GroupParents * Children;
  localparam int unsigned RankItems = (GroupItems > K) ? GroupItems : K;
  localparam int unsigned Rounds = $clog2(Groups);

  // Expansion 4, rank 2, each merge round 2, the half join 1 and the last
  // merge 2, after the cycle that builds the multiples.
  localparam int unsigned MinLatency = 10 + 2 * Rounds;
  localparam int unsigned Pad = (Latency > MinLatency) ? Latency - MinLatency : 0;

  localparam int unsigned Holds = Latency / 2;  // list slots of two cycles each
  localparam int unsigned UpdHold = (Latency - 4) / 2;  // slot seen by the update
  localparam int unsigned MetHold = 1;  // slot seen by the metric settings, cycles 3 and 4

  if (K < 2 || K > BB_K_MAX || (K & (K - 1)) != 0) begin : g_bad_k
    $error("bb_kbest_level: K = %0d is not a power of two from 2 to %0d", K, BB_K_MAX);
  end
  if (Children < 1 || Children > K) begin : g_bad_window
    $error("bb_kbest_level: window %0d is not from 1 to K = %0d", Children, K);
  end
  if (Latency < MinLatency || Latency % 2 != 0) begin : g_bad_latency
    $error(
        "bb_kbest_level: %0d cycles per level, need an even count of at least %0d",
        Latency,
        MinLatency
    );
  end

  typedef struct packed {
    logic                    invalid;
    logic [BB_METRIC_W-1:0]  key;
    logic [BB_METRIC_W-1:0]  c;
    logic [BB_METRIC_W-1:0]  a;
    logic [ParentW-1:0]      parent;
    logic [BB_PAM_IDX_W-1:0] symbol;
  } cand_t;

  typedef struct packed {
    bb_surv_t                surv;
    logic [BB_PAM_IDX_W-1:0] symbol;
    logic [ParentW-1:0]      parent;
  } pick_t;

  // ---------------------------------------------------------------- local phase
  // The lane's phase can arrive late in the cycle, and the parent selection
  // and most enables of the level hang on it, so we register the next cycle's
  // phase, once for the enables and once, inverted, for the selection alone.
  // The phase holds in reset and toggles from the first cycle after it, so
  // the next phase is the input itself in reset and its inverse otherwise.
  logic phase_local;
  logic upper_half;

  always_ff @(posedge clk) begin
    phase_local <= rst_n ? !phase : phase;
    upper_half  <= rst_n ? phase : !phase;
  end

  // ---------------------------------------------------------------- valid
  logic [Latency-1:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[Latency-2:0], in_valid};
  end

  assign out_valid = valid_pipe[Latency-1];

  // ---------------------------------------------------------------- list slots
  // Every slot moves at the end of each phase-low cycle, whether or not a list
  // is present, so slot s always holds the list that arrived 2s+1 or 2s+2
  // cycles ago.
  bb_surv_t      [    K-1:0]               hold_list;
  logic          [    K-1:0][BB_RES_W-1:0] hold_row_b;
  bb_kbest_res_t [UpdHold:1][       K-1:0] hold_b;
  bb_kbest_ctx_t [Holds-1:0]               hold_ctx;

  // The last slot loads the next level's row and its r, so that out_ctx
  // leaves registers. The next level feeds both straight into its row select
  // and its multiples of r, which take most of the cycle.
  logic [KB_ROW_W-1:0] next_row;

  assign next_row = hold_ctx[Holds-2].row - 1'b1;

  always_ff @(posedge clk) begin
    if (!phase_local) begin
      hold_list <= in_list;
      // no list between vectors, so idle slots expand nothing
      for (int n = 0; n < K; n++) hold_list[n].valid <= in_valid && in_list[n].valid;
      // the row's own residual, so the slice starts at a register
      for (int n = 0; n < K; n++) hold_row_b[n] <= in_list[n].b[in_ctx.row];
      hold_ctx[0] <= in_ctx;
      for (int n = 0; n < K; n++) hold_b[1][n] <= hold_list[n].b;
      for (int s = 2; s <= UpdHold; s++) hold_b[s] <= hold_b[s-1];
      for (int s = 1; s < Holds; s++) hold_ctx[s] <= hold_ctx[s-1];
      hold_ctx[Holds-1].row   <= next_row;
      hold_ctx[Holds-1].r_row <= hold_ctx[Holds-2].r_diag[next_row[KB_ROW_W-1:1]];
    end
  end

  // ---------------------------------------------------------------- build, cycle 0
  // The previous level selects r for this row, so that the multiples start
  // at the input without a row select.
  bb_kbest_mult_t [KB_POINTS-1:0] thresh;
  bb_kbest_mult_t [KB_POINTS-1:0] build_thresh;

  always_comb begin
    logic signed [KB_MULT_W-1:0] r;
    r = KB_MULT_W'(in_ctx.r_row);
    for (int i = 0; i < KB_POINTS; i++) build_thresh[i] = bb_kbest_cut(bb_kbest_times(r, i));
  end

  always_ff @(posedge clk) begin
    if (!phase_local) thresh <= build_thresh;
  end

  // ---------------------------------------------------------------- row settings
  logic [1:0] stream0;
  logic [2:0] bits0;
  logic       zero0;
  logic       pass0;

  always_comb begin
    stream0 = hold_ctx[0].row[KB_ROW_W-1:1];
    bits0   = bb_bits_per_axis(hold_ctx[0].mods[stream0]);
    zero0   = hold_ctx[0].zero_diag[stream0];
    pass0   = {1'b0, stream0} >= hold_ctx[0].n_streams;
  end

  // a-priori cost of every point, built in cycle 1
  logic [KB_POINTS-1:0][KB_PI_W-1:0] build_pi;

  always_comb begin
    logic [BB_LEVEL_PRIOR_W-1:0]              raw;
    logic [    BB_BITS_AXIS-1:0][KB_PI_W-1:0] cost_one;
    logic [    BB_BITS_AXIS-1:0][KB_PI_W-1:0] cost_zero;
    raw = hold_ctx[0].level_prior[hold_ctx[0].row];
    for (int i = 0; i < BB_BITS_AXIS; i++) begin
      logic signed [BB_LLR_W-1:0] llr;
      llr          = raw[BB_LLR_W*i+:BB_LLR_W];
      cost_one[i]  = (llr > 0) ? KB_PI_W'(llr) : '0;
      cost_zero[i] = (llr < 0) ? KB_PI_W'(-(KB_PI_W + 1)'(llr)) : '0;
    end
    for (int p = 0; p < KB_POINTS; p++) begin
      logic [BB_PAM_IDX_W-1:0] gray;
      logic [BB_PAM_IDX_W-1:0] label;
      // first label bit is the most significant of the axis' bits
      gray        = BB_PAM_IDX_W'(p) ^ (BB_PAM_IDX_W'(p) >> 1);
      label       = gray << (3'(BB_BITS_AXIS) - bits0);
      build_pi[p] = '0;
      for (int i = 0; i < BB_BITS_AXIS; i++) begin
        if (3'(i) < bits0) begin
          build_pi[p] = build_pi[p] + (label[BB_BITS_AXIS-1-i] ? cost_one[i] : cost_zero[i]);
        end
      end
    end
  end

  // residual stage settings, cycles 2 and 3
  bb_kbest_mult_t [   KB_ODD-1:0]              res_odd;
  logic           [KB_POINTS-1:0][KB_PI_W-1:0] res_pi;
  logic           [          2:0]              res_scale;
  logic                                        met_linf;

  always_ff @(posedge clk) begin
    if (phase_local) begin
      for (int o = 0; o < KB_ODD; o++) res_odd[o] <= thresh[2*o+1];
      res_pi    <= build_pi;
      res_scale <= hold_ctx[0].apriori_scale;
      met_linf  <= hold_ctx[MetHold].norm_linf;
    end
  end

  // ---------------------------------------------------------------- expansion
  // The lower half of the parents enters in cycle 1 (phase high), the upper
  // half in cycle 2.
  cand_t [Half-1:0][Children-1:0] cand;

  for (genvar i = 0; i < Half; i++) begin : g_expand
    logic [ParentW-1:0] position;

    if (K > 2) begin : g_position
      assign position = {upper_half, (ParentW - 1)'(i)};
    end else begin : g_position_half
      assign position = upper_half;
    end

    bb_kbest_expand #(
        .CFG   (CFG),
        .cand_t(cand_t)
    ) u_expand (
        .clk         (clk),
        .in_valid    (hold_list[position].valid),
        .in_parent   (position),
        .in_b        (hold_row_b[position]),
        .in_c        (hold_list[position].c),
        .in_a        (hold_list[position].a),
        .in_bits     (bits0),
        .in_zero_diag(zero0),
        .in_pass     (pass0),
        .in_thresh   (thresh),
        .res_odd     (res_odd),
        .res_pi      (res_pi),
        .res_scale   (res_scale),
        .met_linf    (met_linf),
        .out_cand    (cand[i])
    );
  end

  // ---------------------------------------------------------------- group rank
  // A group shorter than K is filled with missing children, which sort last.
  logic  [Groups-1:0][K-1:0][KB_METRIC_W-1:0] rank_metric;
  cand_t [Groups-1:0][K-1:0]                  rank_cand;

  for (genvar group_index = 0; group_index < Groups; group_index++) begin : g_rank
    logic  [RankItems-1:0][KB_METRIC_W-1:0] metric;
    cand_t [RankItems-1:0]                  group;

    always_comb begin
      for (int g = 0; g < GroupParents; g++) begin
        for (int j = 0; j < Children; j++) begin
          group[g*Children+j] = cand[GroupParents*group_index+g][j];
        end
      end
      for (int j = GroupItems; j < RankItems; j++) begin
        group[j]         = '0;
        group[j].invalid = 1'b1;
        group[j].key     = '1;
      end
      for (int j = 0; j < RankItems; j++) metric[j] = {group[j].invalid, group[j].key};
    end

    bb_kbest_rank #(
        .ITEMS   (RankItems),
        .KEEP    (K),
        .METRIC_W(KB_METRIC_W),
        .item_t  (cand_t)
    ) u_rank (
        .clk       (clk),
        .in_metric (metric),
        .in_item   (group),
        .out_metric(rank_metric[group_index]),
        .out_item  (rank_cand[group_index])
    );
  end

  // ---------------------------------------------------------------- merge rounds
  // Round r merges pairs of the lists of round r - 1, the earlier parents on
  // the x side.
  for (genvar r = 0; r <= Rounds; r++) begin : g_round
    localparam int unsigned Lists = Groups >> r;

    logic  [Lists-1:0][K-1:0][KB_METRIC_W-1:0] metric;
    cand_t [Lists-1:0][K-1:0]                  list;

    if (r == 0) begin : g_ranked
      assign metric = rank_metric;
      assign list   = rank_cand;
    end else begin : g_merged
      for (genvar m = 0; m < Lists; m++) begin : g_merge
        bb_kbest_merge #(
            .ITEMS   (K),
            .METRIC_W(KB_METRIC_W),
            .item_t  (cand_t)
        ) u_merge (
            .clk        (clk),
            .in_metric_x(g_round[r-1].metric[2*m]),
            .in_item_x  (g_round[r-1].list[2*m]),
            .in_metric_y(g_round[r-1].metric[2*m+1]),
            .in_item_y  (g_round[r-1].list[2*m+1]),
            .out_metric (metric[m]),
            .out_item   (list[m])
        );
      end
    end
  end

  // ---------------------------------------------------------------- round delay
  logic  [K-1:0][KB_METRIC_W-1:0] half_metric;
  cand_t [K-1:0]                  half_cand;

  if (Pad == 0) begin : g_no_delay
    assign half_metric = g_round[Rounds].metric[0];
    assign half_cand   = g_round[Rounds].list[0];
  end else begin : g_delay
    logic  [Pad-1:0][K-1:0][KB_METRIC_W-1:0] delay_metric;
    cand_t [Pad-1:0][K-1:0]                  delay_cand;

    always_ff @(posedge clk) begin
      delay_metric[0] <= g_round[Rounds].metric[0];
      delay_cand[0]   <= g_round[Rounds].list[0];
      for (int d = 1; d < Pad; d++) begin
        delay_metric[d] <= delay_metric[d-1];
        delay_cand[d]   <= delay_cand[d-1];
      end
    end

    assign half_metric = delay_metric[Pad-1];
    assign half_cand   = delay_cand[Pad-1];
  end

  // ---------------------------------------------------------------- half join
  // The list of the lower half is ready three cycles before the end and waits
  // one cycle for that of the upper half.
  logic  [K-1:0][KB_METRIC_W-1:0] early_metric;
  cand_t [K-1:0]                  early_cand;

  always_ff @(posedge clk) begin
    if (phase_local) begin
      early_metric <= half_metric;
      early_cand   <= half_cand;
    end
  end

  // ---------------------------------------------------------------- update
  logic [ KB_UPD_ROWS-1:0][KB_ODD-1:0][KB_MULT_W-1:0] coef_odd;
  logic [ KB_UPD_ROWS-1:0][KB_ODD-1:0][KB_MULT_W-1:0] build_coef;
  logic [BB_PAM_IDX_W-1:0]                            upd_half_points;
  logic [BB_PAM_IDX_W-1:0]                            build_half_points;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */  // only this row's fields are read
    bb_kbest_ctx_t       ctx;
    /* verilator lint_on UNUSEDSIGNAL */
    logic          [1:0] stream;
    logic                axis;
    logic                pass;
    ctx    = hold_ctx[UpdHold];
    stream = ctx.row[KB_ROW_W-1:1];
    axis   = ctx.row[0];
    pass   = {1'b0, stream} >= ctx.n_streams;
    build_half_points = BB_PAM_IDX_W'(1) << (bb_bits_per_axis(ctx.mods[stream]) - 3'd1);
    for (int j = 0; j < 3; j++) begin
      logic signed [BB_R_W-1:0]    re;
      logic signed [BB_R_W-1:0]    im;
      logic signed [KB_MULT_W-1:0] coef_even;
      logic signed [KB_MULT_W-1:0] coef_odd_row;
      {im, re} = off_entry(ctx.r_off, 2'(j), stream);
      if (pass || j >= int'(stream)) begin
        coef_even    = '0;
        coef_odd_row = '0;
      end else if (axis) begin
        coef_even    = -KB_MULT_W'(im);
        coef_odd_row = KB_MULT_W'(re);
      end else begin
        coef_even    = KB_MULT_W'(re);
        coef_odd_row = KB_MULT_W'(im);
      end
      for (int o = 0; o < KB_ODD; o++) begin
        build_coef[2*j][o]   = bb_kbest_times(coef_even, 2 * o + 1);
        build_coef[2*j+1][o] = bb_kbest_times(coef_odd_row, 2 * o + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phase_local) begin
      coef_odd        <= build_coef;
      upd_half_points <= build_half_points;
    end
  end

  // r_off(j, k), stored in the order (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
  function automatic logic [2*BB_R_W-1:0] off_entry(
      input logic [BB_OFFDIAG-1:0][2*BB_R_W-1:0] r_off, input logic [1:0] j,
      input logic [1:0] stream);
    case ({
      j, stream
    })
      4'b00_01: return r_off[0];
      4'b00_10: return r_off[1];
      4'b00_11: return r_off[2];
      4'b01_10: return r_off[3];
      4'b01_11: return r_off[4];
      4'b10_11: return r_off[5];
      default:  return '0;
    endcase
  endfunction

  // gather parents and update, both lists
  logic  [1:0][K-1:0][KB_METRIC_W-1:0] join_metric;
  pick_t [1:0][K-1:0]                  join_pick;

  assign join_metric[0] = early_metric;
  assign join_metric[1] = half_metric;

  for (genvar side = 0; side < 2; side++) begin : g_join
    cand_t [K-1:0] list;
    assign list = side ? half_cand : early_cand;

    for (genvar n = 0; n < K; n++) begin : g_pick
      logic          [ParentW-1:0] slot;
      bb_kbest_res_t               updated;

      // the side fixes the top bit of the parent position
      if (K > 2) begin : g_slot
        assign slot = {1'(side), list[n].parent[ParentW-2:0]};
      end else begin : g_slot_side
        assign slot = 1'(side);
      end

      bb_kbest_update u_update (
          .in_b       (hold_b[UpdHold][slot]),
          .in_symbol  (list[n].symbol),
          .half_points(upd_half_points),
          .coef_odd   (coef_odd),
          .out_b      (updated)
      );

      always_comb begin
        join_pick[side][n].surv.b     = updated;
        join_pick[side][n].surv.a     = list[n].a;
        join_pick[side][n].surv.c     = list[n].c;
        join_pick[side][n].surv.valid = !list[n].invalid;
        join_pick[side][n].parent     = list[n].parent;
        join_pick[side][n].symbol     = list[n].symbol;
      end
    end
  end

  // ---------------------------------------------------------------- last merge
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checks only
  logic  [K-1:0][KB_METRIC_W-1:0] final_metric;
  /* verilator lint_on UNUSEDSIGNAL */
  pick_t [K-1:0]                  final_pick;

  bb_kbest_merge #(
      .ITEMS   (K),
      .METRIC_W(KB_METRIC_W),
      .item_t  (pick_t)
  ) u_merge_join (
      .clk        (clk),
      .in_metric_x(join_metric[0]),
      .in_item_x  (join_pick[0]),
      .in_metric_y(join_metric[1]),
      .in_item_y  (join_pick[1]),
      .out_metric (final_metric),
      .out_item   (final_pick)
  );

  always_comb begin
    for (int n = 0; n < K; n++) begin
      out_list[n]       = final_pick[n].surv;
      out_rec[n].symbol = final_pick[n].symbol;
      out_rec[n].parent = BB_PARENT_W'(final_pick[n].parent);
    end
  end

  assign out_ctx = hold_ctx[Holds-1];

`ifndef SYNTHESIS
  // one list per two cycles, in the phase-low cycle, also by the local phase
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !phase)
  else $error("list offered in a phase-high cycle");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !phase_local)
  else $error("list offered in a local phase-high cycle");

  assert property (@(posedge clk) disable iff (!rst_n) phase_local == phase && upper_half == !phase)
  else $error("local phase differs from the lane's");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid)
  else $error("lists closer than two cycles");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> in_ctx.r_row == in_ctx.r_diag[in_ctx.row[KB_ROW_W-1:1]])
  else $error("r of the row differs from the diagonal of its stream");

  // the phase is held through reset and toggles from the first cycle after it
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> phase != $past(phase))
  else $error("phase did not toggle");

  // fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##Latency out_valid)
  else $error("list did not leave after %0d cycles", Latency);

  // sorted by key, valid entries first, keys consistent with the metrics
  for (genvar n = 0; n < K; n++) begin : g_list_checks
    logic [BB_METRIC_W-1:0] key;
    assign key = bb_kbest_usat20({2'b00, out_list[n].c} + {2'b00, out_list[n].a});

    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_list[n].valid |-> final_metric[n] == {1'b0, key})
    else $error("survivor %0d key does not match its metrics", n);

    if (n + 1 < K) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
        out_valid |-> final_metric[n] <= final_metric[n+1])
      else $error("survivors %0d and %0d out of order", n, n + 1);

      assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && out_list[n+1].valid |-> out_list[n].valid)
      else $error("invalid survivor ahead of a valid one at %0d", n);
    end
  end

  // the root has at least one valid survivor and so has every list after it
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_list[0].valid |-> ##Latency out_list[0].valid)
  else $error("list lost its survivors");
`endif

endmodule
