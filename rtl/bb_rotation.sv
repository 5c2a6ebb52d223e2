// Rotation of the received vector by Q^H
//
// Computes y~ = g * Q^H y per sorted stream from the channel-memory row, with
// rounding and saturation after the sum and after the scaling, and gathers the
// a-priori LLRs of each real tree row in sorted order. The 64 products are
// summed in a tree of two-input adds; the rounding constant rides on the last
// add, and the saturation of t shares a stage with the multiply by g. The
// request leaves on the lane chosen at ingest, six cycles after it came in.
module bb_rotation #(
    parameter bb_pkg::bb_cfg_t CFG = bb_pkg::BB_CFG_PRODUCT,
    parameter type vec_t = bb_pkg::bb_vec_t,
    parameter type row_t = bb_pkg::bb_chan_row_t,
    parameter type req_t = bb_pkg::bb_lane_req_t
) (
    input logic clk,
    // the assertions use rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic in_valid,
    // read_en and bank were used by the memory
    /* verilator lint_off UNUSEDSIGNAL */
    input vec_t in_vec,
    /* verilator lint_on UNUSEDSIGNAL */
    input row_t in_row,

    output logic [1:0] lane_valid,
    output req_t       lane_req
);

  import bb_pkg::*;

  localparam int unsigned STAGES = BB_ROT_LAT;
  localparam int unsigned ANT = CFG.antennas;
  localparam int unsigned PROD_W = 2 * BB_SAMPLE_W;  // 32
  localparam int unsigned PAIR_W = PROD_W + 1;  // one antenna, one part
  localparam int unsigned HALF_W = PROD_W + 2;  // two antennas
  localparam int unsigned SUM_W = PROD_W + 3;  // four antennas
  localparam int unsigned T_W = 16;
  localparam int unsigned TG_W = T_W + BB_G_W + 1;
  localparam int unsigned Z_SHIFT = 15;
  localparam int unsigned TG_SHIFT = 14;

  typedef logic signed [BB_SAMPLE_W-1:0] sample_t;

  // valid and payload delay lines
  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0] lane_q;
  req_t              side_q  [STAGES];
  req_t              side_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    lane_q    <= {lane_q[STAGES-2:0], in_vec.lane};
    side_q[0] <= side_in;
    for (int s = 1; s < STAGES; s++) begin
      side_q[s] <= side_q[s-1];
    end
  end

  // a-priori LLRs of each real row in sorted order
  logic [BB_SLOTS-1:0][BB_LLR_W-1:0] prior_slots;

  assign prior_slots = in_vec.prior;

  always_comb begin
    side_in = '0;
    side_in.r_diag = in_row.r_diag;
    side_in.r_off = in_row.r_off;
    side_in.mods = in_row.mods;
    side_in.zero_diag = in_row.zero_diag;
    side_in.perm = in_row.perm;
    side_in.n_streams = in_vec.n_streams;
    side_in.prior = in_vec.prior;
    side_in.settings = in_vec.settings;
    side_in.meta = in_vec.meta;
    for (int k = 0; k < BB_STREAMS; k++) begin
      for (int axis = 0; axis < 2; axis++) begin
        logic [2:0] bits;
        int unsigned base;
        bits = bb_bits_per_axis(in_row.mods[k]);
        base = BB_SLOTS_PER_STREAM * int'(in_row.perm[k]) + axis * int'(bits);
        for (int i = 0; i < BB_LEVEL_PRIOR_W / BB_LLR_W; i++) begin
          if (3'(i) < bits) begin
            side_in.level_prior[2*k+axis][BB_LLR_W*i+:BB_LLR_W] = prior_slots[base+i];
          end
        end
      end
    end
  end

  // stage 1: products
  logic signed [BB_STREAMS-1:0][ANT-1:0][PROD_W-1:0] prod_rr_q;
  logic signed [BB_STREAMS-1:0][ANT-1:0][PROD_W-1:0] prod_ii_q;
  logic signed [BB_STREAMS-1:0][ANT-1:0][PROD_W-1:0] prod_ri_q;
  logic signed [BB_STREAMS-1:0][ANT-1:0][PROD_W-1:0] prod_ir_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < BB_STREAMS; k++) begin
      for (int i = 0; i < ANT; i++) begin
        sample_t qh_re;
        sample_t qh_im;
        sample_t y_re;
        sample_t y_im;
        qh_re = in_row.qh[k][i][BB_QH_W-1:0];
        qh_im = in_row.qh[k][i][2*BB_QH_W-1:BB_QH_W];
        y_re  = in_vec.y[i][BB_SAMPLE_W-1:0];
        y_im  = in_vec.y[i][2*BB_SAMPLE_W-1:BB_SAMPLE_W];
        prod_rr_q[k][i] <= qh_re * y_re;
        prod_ii_q[k][i] <= qh_im * y_im;
        prod_ri_q[k][i] <= qh_re * y_im;
        prod_ir_q[k][i] <= qh_im * y_re;
      end
    end
  end

  // stage 2: complex product per antenna
  logic signed [BB_STREAMS-1:0][ANT-1:0][PAIR_W-1:0] pair_re_q;
  logic signed [BB_STREAMS-1:0][ANT-1:0][PAIR_W-1:0] pair_im_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < BB_STREAMS; k++) begin
      for (int i = 0; i < ANT; i++) begin
        pair_re_q[k][i] <= PAIR_W'(signed'(prod_rr_q[k][i])) - PAIR_W'(signed'(prod_ii_q[k][i]));
        pair_im_q[k][i] <= PAIR_W'(signed'(prod_ri_q[k][i])) + PAIR_W'(signed'(prod_ir_q[k][i]));
      end
    end
  end

  // stage 3: antenna pairs
  logic signed [BB_STREAMS-1:0][1:0][HALF_W-1:0] half_re_q;
  logic signed [BB_STREAMS-1:0][1:0][HALF_W-1:0] half_im_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < BB_STREAMS; k++) begin
      for (int h = 0; h < 2; h++) begin
        half_re_q[k][h] <= HALF_W'(signed'(pair_re_q[k][2*h])) +
            HALF_W'(signed'(pair_re_q[k][2*h+1]));
        half_im_q[k][h] <= HALF_W'(signed'(pair_im_q[k][2*h])) +
            HALF_W'(signed'(pair_im_q[k][2*h+1]));
      end
    end
  end

  // stage 4: z plus the rounding constant
  localparam logic signed [SUM_W-1:0] Z_ROUND = SUM_W'(1) <<< (Z_SHIFT - 1);

  logic signed [BB_STREAMS-1:0][1:0][SUM_W-1:0] z_q;  // [k][part], part 1 = Q

  always_ff @(posedge clk) begin
    for (int k = 0; k < BB_STREAMS; k++) begin
      z_q[k][0] <= SUM_W'(signed'(half_re_q[k][0])) + SUM_W'(signed'(half_re_q[k][1])) + Z_ROUND;
      z_q[k][1] <= SUM_W'(signed'(half_im_q[k][0])) + SUM_W'(signed'(half_im_q[k][1])) + Z_ROUND;
    end
  end

  // stage 5: t = sat16(round(z, 15)), then t * g
  localparam int unsigned ZS_W = SUM_W - Z_SHIFT;

  function automatic logic signed [T_W-1:0] sat_t(input logic signed [ZS_W-1:0] value);
    if (value > ZS_W'(2 ** (T_W - 1) - 1)) begin
      sat_t = T_W'(2 ** (T_W - 1) - 1);
    end else if (value < -ZS_W'(2 ** (T_W - 1))) begin
      sat_t = T_W'(-(2 ** (T_W - 1)));
    end else begin
      sat_t = T_W'(value);
    end
  endfunction

  logic [3:0][BB_G_W-1:0] g_q;
  logic signed [BB_STREAMS-1:0][1:0][TG_W-1:0] tg_q;

  always_ff @(posedge clk) begin
    g_q <= {g_q[2:0], in_vec.g};
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < BB_STREAMS; k++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [T_W-1:0] t;
        t = sat_t(z_q[k][part][SUM_W-1:Z_SHIFT]);
        tg_q[k][part] <= TG_W'(t) * TG_W'(signed'({1'b0, g_q[3]}));
      end
    end
  end

  // stage 6: y~ = sat18(round(t * g, 14)), zero past N_s
  localparam logic signed [TG_W-1:0] TG_ROUND = TG_W'(1) <<< (TG_SHIFT - 1);

  localparam int unsigned YS_W = TG_W - TG_SHIFT;

  function automatic logic signed [BB_RES_W-1:0] sat_y(input logic signed [YS_W-1:0] value);
    if (value > YS_W'(2 ** (BB_RES_W - 1) - 1)) begin
      sat_y = BB_RES_W'(2 ** (BB_RES_W - 1) - 1);
    end else if (value < -YS_W'(2 ** (BB_RES_W - 1))) begin
      sat_y = BB_RES_W'(-(2 ** (BB_RES_W - 1)));
    end else begin
      sat_y = BB_RES_W'(value);
    end
  endfunction

  logic [BB_ROWS-1:0][BB_RES_W-1:0] ytil_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < BB_STREAMS; k++) begin
      for (int part = 0; part < 2; part++) begin
        if (3'(k) < side_q[STAGES-2].n_streams) begin
          ytil_q[2*k+part] <= sat_y(YS_W'((tg_q[k][part] + TG_ROUND) >>> TG_SHIFT));
        end else begin
          ytil_q[2*k+part] <= '0;
        end
      end
    end
  end

  // output
  always_comb begin
    lane_req = side_q[STAGES-1];
    lane_req.ytil = ytil_q;
    lane_valid[0] = valid_q[STAGES-1] && !lane_q[STAGES-1];
    lane_valid[1] = valid_q[STAGES-1] && lane_q[STAGES-1];
  end

`ifndef SYNTHESIS
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##(STAGES) lane_valid[$past(
      in_vec.lane, STAGES
  )]);

  a_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_valid));

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) |lane_valid |-> $past(in_valid, STAGES));
`endif

endmodule
