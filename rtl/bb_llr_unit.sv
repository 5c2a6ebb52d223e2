// Max-log LLR unit of one detection lane
//
// The leaf list gives every survivor's key, and its distance to the best key
// is turned into a magnitude while the survivor memory traces the paths. Once
// the paths arrive, the first valid survivor that disagrees with the best one
// on a bit sets that bit's magnitude, the best bit sets the sign, and the LLRs
// are placed in user slot order, with the a-priori LLR removed in extrinsic
// mode. The port groups are labeled with the cycle, counted from the leaf
// list, in which they are valid.
module bb_llr_unit
  import bb_pkg::*;
#(
    parameter bb_cfg_t CFG = BB_CFG_PRODUCT
) (
    input  logic                                                           clk,
    /* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset too
    input  logic                                                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // cycle 0
    input  logic                                                           leaf_valid,
    input  bb_surv_t     [      CFG.k-1:0]                                 leaf,
    // cycle 1
    input  logic         [ BB_STREAMS-1:0][         1:0]                   perm,
    input  logic         [ BB_STREAMS-1:0][BB_MOD_W-1:0]                   mods,
    input  logic         [ BB_STREAMS-1:0]                                 zero_diag,
    input  logic         [            2:0]                                 n_streams,
    input  bb_settings_t                                                   settings,
    input  logic                                                           blank,
    // cycle BB_LLR_LAT - 3
    input  logic                                                           path_valid,
    input  logic         [      CFG.k-1:0][ BB_ROWS-1:0][BB_PAM_IDX_W-1:0] path,
    // cycle BB_LLR_LAT - 1
    input  logic         [BB_LLR_BITS-1:0]                                 prior,
    // cycle BB_LLR_LAT
    output logic                                                           out_valid,
    output logic         [BB_LLR_BITS-1:0]                                 llr
);

  localparam int unsigned K = CFG.k;
  localparam int unsigned KEY_W = BB_METRIC_W;
  localparam int unsigned DIFF_W = KEY_W + 1;
  localparam int unsigned MAG_W = BB_LLR_W - 1;
  localparam int unsigned SLOTS = BB_SLOTS_PER_STREAM;
  localparam logic [KEY_W-1:0] KEY_MAX = '1;
  localparam logic signed [DIFF_W-1:0] MAG_MAX = (1 <<< MAG_W) - 1;
  localparam logic signed [BB_LLR_W+1:0] LLR_MAX = (1 <<< MAG_W) - 1;

  // pipeline stages, in cycles after the leaf list
  localparam int unsigned CTX_STAGE = 1;
  localparam int unsigned MAG_STAGE = 2;
  localparam int unsigned PATH_STAGE = BB_LLR_LAT - 3;
  localparam int unsigned PICK_STAGE = PATH_STAGE + 1;
  localparam int unsigned PLACE_STAGE = PATH_STAGE + 2;

  if (BB_LLR_LAT != 8) begin : g_bad_latency
    $error("bb_llr_unit: the pipeline is laid out for eight stages");
  end
  if (BB_PAM_IDX_W != BB_BITS_AXIS || 2 * BB_BITS_AXIS > SLOTS || BB_SLOTS != BB_STREAMS * SLOTS)
  begin : g_bad_slots
    $error("bb_llr_unit: slot layout does not hold the labels");
  end

  typedef logic [BB_PAM_IDX_W-1:0] pam_t;
  typedef logic [BB_BITS_AXIS-1:0] width_t;  // one-hot, bit m-1 for m bits per axis
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic signed [BB_LLR_W-1:0] llr_t;

  typedef struct packed {
    logic [BB_STREAMS-1:0][1:0]          perm;
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;
    logic [BB_STREAMS-1:0]               zero_diag;
    logic [2:0]                          n_streams;
    bb_settings_t                        settings;
    logic                                blank;
  } ctx_t;

  // label bit b of a stream, from the Gray codes of its two axes; the loop
  // keeps every bit select constant
  function automatic logic label_bit(input pam_t gray_i, input pam_t gray_q, input width_t width,
                                     input int unsigned b);
    logic value;
    value = 1'b0;
    for (int m = 1; m <= BB_BITS_AXIS; m++) begin
      if (b < m) begin
        value = value | (width[m-1] & gray_i[m-1-b]);
      end else if (b < 2 * m) begin
        value = value | (width[m-1] & gray_q[2*m-1-b]);
      end
    end
    return value;
  endfunction

  // stage valids
  logic [BB_LLR_LAT:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[BB_LLR_LAT-1:1], leaf_valid};
    end
  end

  // context and entry valid pipelines
  ctx_t         ctx_q        [CTX_STAGE+1:PLACE_STAGE-1];
  logic [K-1:0] entry_valid_q[             1:PATH_STAGE];

  always_ff @(posedge clk) begin
    if (leaf_valid) begin
      for (int i = 0; i < K; i++) begin
        entry_valid_q[1][i] <= leaf[i].valid;
      end
    end
    if (valid_q[CTX_STAGE]) begin
      ctx_q[CTX_STAGE+1] <= '{
          perm: perm,
          mods: mods,
          zero_diag: zero_diag,
          n_streams: n_streams,
          settings: settings,
          blank: blank
      };
    end
    for (int s = 2; s <= PATH_STAGE; s++) begin
      if (valid_q[s-1]) begin
        entry_valid_q[s] <= entry_valid_q[s-1];
      end
    end
    for (int s = CTX_STAGE + 2; s < PLACE_STAGE; s++) begin
      if (valid_q[s-1]) begin
        ctx_q[s] <= ctx_q[s-1];
      end
    end
  end

  // keys
  logic [K-1:0][KEY_W-1:0] key_q;

  always_ff @(posedge clk) begin
    if (leaf_valid) begin
      for (int i = 0; i < K; i++) begin
        logic [KEY_W:0] sum;
        sum = {1'b0, leaf[i].c} + {1'b0, leaf[i].a};
        key_q[i] <= sum[KEY_W] ? KEY_MAX : sum[KEY_W-1:0];
      end
    end
  end

  // distance to the best key
  logic [K-1:0][DIFF_W-1:0] diff_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int i = 0; i < K; i++) begin
        diff_q[i] <= {1'b0, key_q[i]} - {1'b0, key_q[0]};
      end
    end
  end

  // magnitudes, held until the paths are in
  mag_t [K-1:0] mag_q[MAG_STAGE+1:PICK_STAGE];

  always_ff @(posedge clk) begin
    if (valid_q[MAG_STAGE]) begin
      for (int i = 0; i < K; i++) begin
        logic signed [DIFF_W-1:0] shifted;
        shifted = $signed(diff_q[i]) >>> ctx_q[MAG_STAGE].settings.llr_shift;
        if (shifted > MAG_MAX) begin
          mag_q[MAG_STAGE+1][i] <= '1;
        end else if (shifted < 1) begin
          mag_q[MAG_STAGE+1][i] <= mag_t'(1);
        end else begin
          mag_q[MAG_STAGE+1][i] <= mag_t'(shifted);
        end
      end
    end
    for (int s = MAG_STAGE + 2; s <= PICK_STAGE; s++) begin
      if (valid_q[s-1]) begin
        mag_q[s] <= mag_q[s-1];
      end
    end
  end

  // Bits per axis of each sorted stream, one-hot and a stage early. The label
  // selects of all 48 bits hang on these, and decoding the modulation in the
  // search stage itself was its longest path.
  width_t [BB_STREAMS-1:0] width_q;

  always_ff @(posedge clk) begin
    if (valid_q[PATH_STAGE-1]) begin
      for (int k = 0; k < BB_STREAMS; k++) begin
        for (int m = 1; m <= BB_BITS_AXIS; m++) begin
          width_q[k][m-1] <= int'(bb_bits_per_axis(ctx_q[PATH_STAGE-1].mods[k])) == m;
        end
      end
    end
  end

  // counter-hypotheses, in sorted stream order
  logic [BB_STREAMS-1:0][SLOTS-1:0]        best_d;
  logic [BB_STREAMS-1:0][SLOTS-1:0]        found_d;
  logic [BB_STREAMS-1:0][SLOTS-1:0][K-1:0] counter_d;
  logic [BB_STREAMS-1:0][SLOTS-1:0]        best_q;
  logic [BB_STREAMS-1:0][SLOTS-1:0]        found_q;
  logic [BB_STREAMS-1:0][SLOTS-1:0][K-1:0] counter_q;

  always_comb begin
    for (int k = 0; k < BB_STREAMS; k++) begin
      pam_t [K-1:0] gray_i;
      pam_t [K-1:0] gray_q;
      for (int i = 0; i < K; i++) begin
        gray_i[i] = path[i][2*k] ^ (path[i][2*k] >> 1);
        gray_q[i] = path[i][2*k+1] ^ (path[i][2*k+1] >> 1);
      end
      for (int b = 0; b < SLOTS; b++) begin
        logic [K-1:0] bit_value;
        logic [K-1:0] differ;
        logic         earlier;
        for (int i = 0; i < K; i++) begin
          bit_value[i] = label_bit(gray_i[i], gray_q[i], width_q[k], b);
        end
        differ  = entry_valid_q[PATH_STAGE] & (bit_value ^ {K{bit_value[0]}});
        earlier = 1'b0;
        for (int i = 0; i < K; i++) begin
          counter_d[k][b][i] = differ[i] && !earlier;
          earlier = earlier || differ[i];
        end
        best_d[k][b]  = bit_value[0];
        found_d[k][b] = earlier;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[PATH_STAGE]) begin
      best_q    <= best_d;
      found_q   <= found_d;
      counter_q <= counter_d;
    end
  end

  // signed LLRs in sorted order, and the routing to user streams
  llr_t [BB_STREAMS-1:0][     SLOTS-1:0] sorted_d;
  logic [BB_STREAMS-1:0][BB_STREAMS-1:0] route_d;
  logic [BB_STREAMS-1:0][     SLOTS-1:0] keep_d;
  llr_t [BB_STREAMS-1:0][     SLOTS-1:0] sorted_q;
  logic [BB_STREAMS-1:0][BB_STREAMS-1:0] route_q;
  logic [BB_STREAMS-1:0][     SLOTS-1:0] keep_q;
  logic                                  extrinsic_q;

  always_comb begin
    ctx_t ctx;
    logic [BB_STREAMS-1:0][SLOTS-1:0] present;
    ctx = ctx_q[PICK_STAGE];

    for (int k = 0; k < BB_STREAMS; k++) begin
      logic [2:0] bits_axis;
      bits_axis = bb_bits_per_axis(ctx.mods[k]);
      for (int b = 0; b < SLOTS; b++) begin
        mag_t mag;
        mag = '0;
        for (int i = 1; i < K; i++) begin
          mag = mag | (counter_q[k][b][i] ? mag_q[PICK_STAGE][i] : '0);
        end
        if (!found_q[k][b]) begin
          mag = ctx.settings.clip;
        end
        sorted_d[k][b] = best_q[k][b] ? -llr_t'({1'b0, mag}) : llr_t'({1'b0, mag});
        present[k][b] = (k < int'(ctx.n_streams)) && !ctx.zero_diag[k]
                        && (b < 2 * int'(bits_axis)) && !ctx.blank;
      end
    end

    // sorted stream k is user stream perm[k]
    for (int u = 0; u < BB_STREAMS; u++) begin
      for (int k = 0; k < BB_STREAMS; k++) begin
        route_d[u][k] = (int'(ctx.perm[k]) == u);
      end
      for (int b = 0; b < SLOTS; b++) begin
        keep_d[u][b] = 1'b0;
        for (int k = 0; k < BB_STREAMS; k++) begin
          keep_d[u][b] = keep_d[u][b] || (route_d[u][k] && present[k][b]);
        end
        keep_d[u][b] = keep_d[u][b] && (u < int'(ctx.n_streams));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[PICK_STAGE]) begin
      sorted_q    <= sorted_d;
      route_q     <= route_d;
      keep_q      <= keep_d;
      extrinsic_q <= ctx_q[PICK_STAGE].settings.llr_extrinsic;
    end
  end

  // user order, extrinsic removal and masking
  logic [BB_LLR_BITS-1:0] llr_d;
  logic [BB_LLR_BITS-1:0] llr_q;

  always_comb begin
    for (int u = 0; u < BB_STREAMS; u++) begin
      for (int b = 0; b < SLOTS; b++) begin
        llr_t                       value;
        llr_t                       apriori;
        logic signed [BB_LLR_W+1:0] removed;
        value = '0;
        for (int k = 0; k < BB_STREAMS; k++) begin
          value = value | (route_q[u][k] ? sorted_q[k][b] : '0);
        end
        apriori = prior[BB_LLR_W*(SLOTS*u+b)+:BB_LLR_W];
        removed = (BB_LLR_W + 2)'(value) - (BB_LLR_W + 2)'(apriori);
        if (removed > LLR_MAX) begin
          removed = LLR_MAX;
        end else if (removed < -LLR_MAX) begin
          removed = -LLR_MAX;
        end
        if (!keep_q[u][b]) begin
          llr_d[BB_LLR_W*(SLOTS*u+b)+:BB_LLR_W] = '0;
        end else if (extrinsic_q) begin
          llr_d[BB_LLR_W*(SLOTS*u+b)+:BB_LLR_W] = llr_t'(removed);
        end else begin
          llr_d[BB_LLR_W*(SLOTS*u+b)+:BB_LLR_W] = value;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[PLACE_STAGE]) begin
      llr_q <= llr_d;
    end
  end

  assign out_valid = valid_q[BB_LLR_LAT];
  assign llr       = llr_q;

`ifndef SYNTHESIS
  // best bits and settings in user order, for the sign check only
  logic [          BB_STREAMS-1:0][SLOTS-1:0] best_pick_q;
  logic [          BB_STREAMS-1:0][SLOTS-1:0] best_user_q;
  logic [          BB_STREAMS-1:0][SLOTS-1:0] keep_user_q;
  logic [               MAG_W-1:0]            clip_pick_q;
  logic [               MAG_W-1:0]            clip_user_q;
  logic                                       extrinsic_user_q;
  logic [BB_LLR_BITS/BB_LLR_W-1:0]            sign_error;

  always_ff @(posedge clk) begin
    if (valid_q[PICK_STAGE]) begin
      best_pick_q <= best_q;
      clip_pick_q <= ctx_q[PICK_STAGE].settings.clip;
    end
    if (valid_q[PLACE_STAGE]) begin
      for (int u = 0; u < BB_STREAMS; u++) begin
        for (int b = 0; b < SLOTS; b++) begin
          best_user_q[u][b] <= 1'b0;
          for (int k = 0; k < BB_STREAMS; k++) begin
            if (route_q[u][k] && best_pick_q[k][b]) begin
              best_user_q[u][b] <= 1'b1;
            end
          end
        end
      end
      keep_user_q      <= keep_q;
      clip_user_q      <= clip_pick_q;
      extrinsic_user_q <= extrinsic_q;
    end
  end

  // a zero LLR is only right when the clip is zero and no survivor disagrees
  always_comb begin
    for (int u = 0; u < BB_STREAMS; u++) begin
      for (int b = 0; b < SLOTS; b++) begin
        llr_t value;
        value = llr[BB_LLR_W*(SLOTS*u+b)+:BB_LLR_W];
        sign_error[SLOTS*u+b] = keep_user_q[u][b]
            && !((value != 0 && value[BB_LLR_W-1] == best_user_q[u][b])
                 || (value == 0 && clip_user_q == 0));
      end
    end
  end

  a_one_per_two :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_valid |=> !leaf_valid)
  else $error("bb_llr_unit: leaf lists in consecutive cycles");

  a_path_latency :
  assert property (@(posedge clk) disable iff (!rst_n) path_valid == valid_q[PATH_STAGE])
  else $error("bb_llr_unit: paths off their stage");

  a_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !extrinsic_user_q |-> sign_error == '0)
  else $error("bb_llr_unit: LLR sign disagrees with the best path, slots %h", sign_error);
`endif

endmodule
