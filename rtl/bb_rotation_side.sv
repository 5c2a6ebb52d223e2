// Lane request of the rotation, beside the y~ datapath
//
// Carries the channel row, settings and metadata of each vector through the
// rotation's eight stages, and gathers the a-priori LLRs of each real tree row
// in sorted order on the way in. It also delays g, its exponent and N_s to
// the stages of the streams that use them, and picks the lane chosen at
// ingest.
module bb_rotation_side #(
    parameter type vec_t = bb_pkg::bb_vec_t,
    parameter type row_t = bb_pkg::bb_chan_row_t,
    parameter type req_t = bb_pkg::bb_lane_req_t
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    // read_en and bank were used by the memory, y and qh go to the streams
    /* verilator lint_off UNUSEDSIGNAL */
    input vec_t in_vec,
    input row_t in_row,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [bb_pkg::BB_G_W-1:0]       stream_g,       // stage 5
    output logic [bb_pkg::BB_G_EXP_W-1:0]   stream_g_exp,   // stage 7
    output logic [bb_pkg::BB_STREAMS-1:0]   stream_active,  // stage 7
    output logic [1:0]                      lane_valid,
    output req_t                            lane_req        // y~ left zero
);

  import bb_pkg::*;

  localparam int unsigned STAGES = BB_ROT_LAT;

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

  // g for the copies ahead of the multiply of stage 7, its exponent for the
  // shift of stage 8
  logic [STAGES-4:0][BB_G_W-1:0] g_q;
  logic [STAGES-2:0][BB_G_EXP_W-1:0] g_exp_q;

  always_ff @(posedge clk) begin
    g_q <= {g_q[STAGES-5:0], in_vec.g};
    g_exp_q <= {g_exp_q[STAGES-3:0], in_vec.g_exp};
  end

  assign stream_g = g_q[STAGES-4];
  assign stream_g_exp = g_exp_q[STAGES-2];

  // streams past N_s give zeros at stage 8
  always_comb begin
    for (int k = 0; k < BB_STREAMS; k++) begin
      stream_active[k] = 3'(k) < side_q[STAGES-2].n_streams;
    end
  end

  // output
  assign lane_req = side_q[STAGES-1];
  assign lane_valid[0] = valid_q[STAGES-1] && !lane_q[STAGES-1];
  assign lane_valid[1] = valid_q[STAGES-1] && lane_q[STAGES-1];

endmodule
