// Detection lane testbench, bit-exact against the reference model

module bb_lane_tb #(
    parameter int unsigned K_BEST = 16,
    parameter int unsigned WINDOW = 16,
    parameter int unsigned LEVEL_LATENCY = bb_pkg::BB_CFG_PRODUCT.level_latency
);
  import bb_pkg::*;
  import bb_stim_pkg::*;

  `include "bb_model_dpi.svh"

  // the product build with the K, window and level latency under test
  localparam bb_cfg_t CFG = '{
      k: K_BEST,
      window: WINDOW,
      levels: BB_CFG_PRODUCT.levels,
      antennas: BB_CFG_PRODUCT.antennas,
      max_bits_axis: BB_CFG_PRODUCT.max_bits_axis,
      subcarriers: BB_CFG_PRODUCT.subcarriers,
      skid_depth: BB_CFG_PRODUCT.skid_depth,
      desc_depth: BB_CFG_PRODUCT.desc_depth,
      level_latency: LEVEL_LATENCY
  };
  localparam int LEVELS = CFG.levels;
  localparam int K = CFG.k;
  localparam int REC_W = $bits(bb_surv_rec_t);
  localparam int METRIC_ENTRY_W = 1 + 2 * BB_METRIC_W;
  localparam int METRIC_MAX = (1 << BB_METRIC_W) - 1;
  localparam int LANE_LAT = bb_lane_latency(CFG);
  localparam int DRAIN_CYCLES = 4 * LANE_LAT;
  localparam int R_ONE = 1 << BB_R_FRAC;
  localparam int R_MAX = (1 << (BB_R_W - 1)) - 1;
  localparam int RES_MAX = (1 << (BB_RES_W - 1)) - 1;
  localparam int REPORT_LIMIT = 20;

  typedef bb_surv_rec_t [K-1:0] rec_list_t;
  typedef logic [K-1:0][METRIC_ENTRY_W-1:0] metric_list_t;

  class lane_item;
    string        name;
    int           id;
    bb_lane_req_t req;
    bb_lane_rsp_t rsp;
    int           n_valid  [LEVELS];
    rec_list_t    recs     [LEVELS];
    metric_list_t metrics  [LEVELS];
    longint       in_cycle;
  endclass

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         phase;
  logic         in_valid = 1'b0;
  bb_lane_req_t in_req = '0;
  logic         out_valid;
  bb_lane_rsp_t out_rsp;

  always #1 clk = ~clk;

  // in_valid only in phase-low cycles; phase holds in reset, as in the top
  initial phase = 1'b1;
  always @(posedge clk) if (rst_n) phase <= ~phase;

  bb_lane #(
      .CFG(CFG)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .phase    (phase),
      .in_valid (in_valid),
      .in_req   (in_req),
      .out_valid(out_valid),
      .out_rsp  (out_rsp)
  );

  // results
  int       errors = 0;
  int       model_errors = 0;
  int       vectors_sent = 0;
  int       outputs_checked = 0;
  int       lists_checked = 0;
  int       survivors_checked = 0;
  int       leaf_lists_checked = 0;
  int       paths_checked = 0;
  int       signs_checked = 0;
  int       llrs_recomputed = 0;
  int       trees_recomputed = 0;
  int       tie_lists = 0;
  int       passthrough_symbol_diffs = 0;
  int       level_latency                [LEVELS];
  int       level_latency_bad            [LEVELS];
  int       lane_latency = -1;
  int       leaf_latency = -1;
  int       leaf_latency_bad = 0;
  int       run_seed = 0;
  int       reps = 2;
  int       reset_cycles = 5;
  longint   cycle = 0;

  lane_item sent_q                       [     $];
  lane_item flight_q                     [     $];
  lane_item stage_q                      [LEVELS] [$];
  lane_item leaf_q                       [     $];

  function automatic void fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("[%0d] MISMATCH %s", cycle, message);
  endfunction

  function automatic void model_fail(lane_item item, string message);
    model_errors++;
    if (model_errors <= REPORT_LIMIT) $display("MODEL %s #%0d: %s", item.name, item.id, message);
  endfunction

  // model access
  function automatic bb_lane_req_t rotate(bb_vec_t vec, bb_chan_row_t row);
    bit [$bits(bb_vec_t)-1:0] vec_bits = vec;
    bit [$bits(bb_chan_row_t)-1:0] row_bits = row;
    bit [$bits(bb_lane_req_t)-1:0] req_bits;
    bb_model_rotate(vec_bits, row_bits, req_bits);
    return bb_lane_req_t'(req_bits);
  endfunction

  function automatic bb_chan_row_t sorted_qr(bb_qr_req_t req);
    bit [  $bits(bb_qr_req_t)-1:0] req_bits = req;
    bit [$bits(bb_chan_row_t)-1:0] row_bits;
    bb_model_qr(req_bits, row_bits);
    return bb_chan_row_t'(row_bits);
  endfunction

  function automatic int stream_bits(bb_lane_req_t req, int k);
    return bb_axis_bits(req.mods[k]);
  endfunction

  function automatic bit row_present(bb_lane_req_t req, int rho);
    return rho < 2 * int'(req.n_streams);
  endfunction

  function automatic int children_per_parent(bb_lane_req_t req, int rho);
    int bits;
    if (!row_present(req, rho)) return 1;
    if (req.zero_diag[rho/2]) return 1;
    bits = stream_bits(req, rho / 2);
    return ((1 << bits) < int'(WINDOW)) ? (1 << bits) : int'(WINDOW);
  endfunction

  function automatic int metric_c(metric_list_t list, int n);
    return int'(list[n][BB_METRIC_W-1:0]);
  endfunction

  function automatic int metric_a(metric_list_t list, int n);
    return int'(list[n][2*BB_METRIC_W-1:BB_METRIC_W]);
  endfunction

  function automatic bit metric_valid(metric_list_t list, int n);
    return list[n][2*BB_METRIC_W];
  endfunction

  function automatic int metric_key(metric_list_t list, int n);
    int sum = metric_c(list, n) + metric_a(list, n);
    return (sum > METRIC_MAX) ? METRIC_MAX : sum;
  endfunction

  function automatic bit llr_zeroed(bb_lane_req_t req);
    return req.meta.flags.not_ready || req.meta.flags.index_err;
  endfunction

  // Checks of the model's tree against the Tree section: list sizes, parent
  // range, sort order with the tie order, pass-through levels, and metrics
  // that never decrease along a path.
  function automatic void check_tree(lane_item item);
    int parents = 1;
    bit any_tie = 1'b0;
    if (llr_zeroed(item.req)) return;
    for (int t = 1; t <= LEVELS; t++) begin
      int rho = LEVELS - t;
      int s = t - 1;
      int expect_count = parents * children_per_parent(item.req, rho);
      if (expect_count > K) expect_count = K;
      if (item.n_valid[s] != expect_count)
        model_fail(item, $sformatf(
                   "stage %0d holds %0d survivors, expected %0d", t, item.n_valid[s], expect_count
                   ));
      for (int n = 0; n < K; n++) begin
        bit want_valid = n < item.n_valid[s];
        if (metric_valid(item.metrics[s], n) != want_valid)
          model_fail(item, $sformatf(
                     "stage %0d entry %0d valid flag %0b", t, n, metric_valid(item.metrics[s], n)));
      end
      for (int n = 0; n < item.n_valid[s]; n++) begin
        int parent = int'(item.recs[s][n].parent);
        int symbol = int'(item.recs[s][n].symbol);
        int parent_c = (t == 1) ? 0 : metric_c(item.metrics[s-1], parent);
        int parent_a = (t == 1) ? 0 : metric_a(item.metrics[s-1], parent);
        if (parent >= parents) begin
          model_fail(item, $sformatf("stage %0d entry %0d parent %0d of %0d", t, n, parent, parents
                     ));
          continue;
        end
        if (metric_c(item.metrics[s], n) < parent_c || metric_a(item.metrics[s], n) < parent_a)
          model_fail(item, $sformatf(
                     "stage %0d entry %0d metric (c %0d, a %0d) below parent (c %0d, a %0d)",
                     t,
                     n,
                     metric_c(
                         item.metrics[s], n
                     ),
                     metric_a(
                         item.metrics[s], n
                     ),
                     parent_c,
                     parent_a
                     ));
        if (!row_present(item.req, rho)) begin
          if (parent != n || metric_c(
                  item.metrics[s], n
              ) != parent_c || metric_a(
                  item.metrics[s], n
              ) != parent_a)
            model_fail(item, $sformatf("pass-through stage %0d entry %0d changed", t, n));
        end else begin
          int bits = stream_bits(item.req, rho / 2);
          if (item.req.zero_diag[rho/2] && symbol != (1 << (bits - 1)))
            model_fail(item, $sformatf("zero-diagonal stage %0d entry %0d symbol %0d", t, n, symbol
                       ));
          if (symbol >= (1 << bits))
            model_fail(item, $sformatf(
                       "stage %0d entry %0d symbol %0d outside %0d points", t, n, symbol, 1 << bits
                       ));
        end
        if (n > 0) begin
          int key_prev = metric_key(item.metrics[s], n - 1);
          int key_this = metric_key(item.metrics[s], n);
          int parent_prev = int'(item.recs[s][n-1].parent);
          if (key_this < key_prev)
            model_fail(item, $sformatf("stage %0d list not sorted at entry %0d", t, n));
          if (key_this == key_prev) begin
            any_tie = 1'b1;
            if (parent < parent_prev)
              model_fail(item, $sformatf("stage %0d equal keys out of list order at entry %0d", t, n
                         ));
            if (parent == parent_prev && symbol == int'(item.recs[s][n-1].symbol) && row_present(
                    item.req, rho
                ) && !item.req.zero_diag[rho/2])
              model_fail(item, $sformatf("stage %0d duplicate child at entry %0d", t, n));
          end
        end
      end
      parents = item.n_valid[s];
    end
    if (any_tie) tie_lists++;
  endfunction

  // Tree section worked independently of the model: children, metrics,
  // selection and update per stage, compared entry by entry.
  typedef struct {
    int b[BB_ROWS];
    int c;
    int a;
    int key;
    int symbol;
    int parent;
  } path_t;

  function automatic int sat(int value, int width);
    int high = (1 << (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  function automatic int usat20(longint value);
    return (value > METRIC_MAX) ? METRIC_MAX : int'(value);
  endfunction

  function automatic int offdiag_index(int j, int k);
    case ({
      j[1:0], k[1:0]
    })
      4'b0001: return 0;
      4'b0010: return 1;
      4'b0011: return 2;
      4'b0110: return 3;
      4'b0111: return 4;
      default: return 5;
    endcase
  endfunction

  function automatic int prior_cost(lane_item item, int rho, int index);
    int k = rho / 2;
    int axis = rho % 2;
    int bits = stream_bits(item.req, k);
    int label = bb_gray(index);
    int cost = 0;
    for (int i = 0; i < bits; i++) begin
      int slot = BB_SLOTS_PER_STREAM * int'(item.req.perm[k]) + axis * bits + i;
      int llr = int'($signed(item.req.prior[8*slot+:8]));
      int label_bit = (label >> (bits - 1 - i)) & 1;
      if ((label_bit == 1 && llr > 0) || (label_bit == 0 && llr < 0))
        cost += (llr < 0) ? -llr : llr;
    end
    return cost;
  endfunction

  function automatic void independent_tree(lane_item item);
    path_t list[$];
    path_t root;
    bb_settings_t settings = item.req.settings;
    for (int rho = 0; rho < BB_ROWS; rho++) root.b[rho] = int'($signed(item.req.ytil[rho]));
    root.c = 0;
    root.a = 0;
    root.key = 0;
    root.symbol = 0;
    root.parent = 0;
    list.push_back(root);
    for (int t = 1; t <= LEVELS; t++) begin
      int rho = LEVELS - t;
      int k = rho / 2;
      int axis = rho % 2;
      path_t candidates[$];
      path_t next[$];
      if (row_present(item.req, rho)) begin
        int bits = stream_bits(item.req, k);
        int r = int'(item.req.r_diag[k]);
        bit zero = item.req.zero_diag[k];
        for (int parent = 0; parent < list.size(); parent++) begin
          int order[$];
          longint distance[$];
          int b = list[parent].b[rho];
          // nearest first, lower point first on equal distance
          for (int index = 0; index < (1 << bits); index++) begin
            longint gap = longint'(b) - longint'(r) * bb_pam_value(index, bits);
            int slot = order.size();
            if (gap < 0) gap = -gap;
            while (slot > 0 && distance[slot-1] > gap) slot--;
            order.insert(slot, index);
            distance.insert(slot, gap);
          end
          if (zero) order = '{1 << (bits - 1)};
          for (int rank = 0; rank < order.size() && rank < CFG.window; rank++) begin
            path_t child = list[parent];
            int symbol = bb_pam_value(order[rank], bits);
            longint error = longint'(b) - longint'(r) * symbol;
            longint q = ((error < 0) ? -error : error) >> 2;
            int dc;
            if (q > 65535) q = 65535;
            dc = int'((q * q) >> 12);
            child.c = settings.norm_linf ? ((list[parent].c > dc) ? list[parent].c : dc) :
                usat20(longint'(list[parent].c) + dc);
            child.a = usat20(
                longint'(list[parent].a) + (longint'(zero ? 0 : prior_cost(
                    item, rho, order[rank])) << settings.apriori_scale)
            );
            child.key = usat20(longint'(child.c) + child.a);
            child.symbol = order[rank];
            child.parent = parent;
            for (int j = 0; j < k; j++) begin
              logic [2*BB_R_W-1:0] rjk = item.req.r_off[offdiag_index(j, k)];
              int re = int'($signed(rjk[BB_R_W-1:0]));
              int im = int'($signed(rjk[2*BB_R_W-1:BB_R_W]));
              if (axis == 0) begin
                child.b[2*j]   = sat(child.b[2*j] - re * symbol, BB_RES_W);
                child.b[2*j+1] = sat(child.b[2*j+1] - im * symbol, BB_RES_W);
              end else begin
                child.b[2*j]   = sat(child.b[2*j] + im * symbol, BB_RES_W);
                child.b[2*j+1] = sat(child.b[2*j+1] - re * symbol, BB_RES_W);
              end
            end
            candidates.push_back(child);
          end
        end
        // stable insertion by key, so equal keys keep list order
        foreach (candidates[n]) begin
          int slot = next.size();
          while (slot > 0 && next[slot-1].key > candidates[n].key) slot--;
          next.insert(slot, candidates[n]);
        end
        while (next.size() > K) void'(next.pop_back());
      end else begin
        for (int n = 0; n < list.size(); n++) begin
          path_t same = list[n];
          same.parent = n;
          next.push_back(same);
        end
      end
      if (next.size() != item.n_valid[t-1]) begin
        model_fail(
            item, $sformatf(
            "stage %0d: %0d survivors, independent tree %0d", t, item.n_valid[t-1], next.size()));
        return;
      end
      for (int n = 0; n < next.size(); n++) begin
        bit symbol_differs = row_present(
            item.req, rho
        ) && int'(item.recs[t-1][n].symbol) != next[n].symbol;
        if (symbol_differs || int'(item.recs[t-1][n].parent) != next[n].parent || metric_c(
                item.metrics[t-1], n
            ) != next[n].c || metric_a(
                item.metrics[t-1], n
            ) != next[n].a) begin
          model_fail(item, $sformatf(
                     "stage %0d entry %0d: (symbol %0d, parent %0d, c %0d, a %0d), independent tree (%0d, %0d, %0d, %0d)",
                     t,
                     n,
                     item.recs[t-1][n].symbol,
                     item.recs[t-1][n].parent,
                     metric_c(
                         item.metrics[t-1], n
                     ),
                     metric_a(
                         item.metrics[t-1], n
                     ),
                     next[n].symbol,
                     next[n].parent,
                     next[n].c,
                     next[n].a
                     ));
          return;
        end
      end
      list = next;
    end
    trees_recomputed++;
  endfunction

  // PAM index of every row along the path of leaf entry n
  function automatic void trace_path(lane_item item, int leaf, output int symbols[BB_ROWS]);
    int position = leaf;
    for (int t = LEVELS; t >= 1; t--) begin
      symbols[LEVELS-t] = int'(item.recs[t-1][position].symbol);
      position = int'(item.recs[t-1][position].parent);
    end
  endfunction

  function automatic int path_bit(bb_lane_req_t req, int symbols[BB_ROWS], int k, int b);
    int bits = stream_bits(req, k);
    int axis = b / bits;
    int i = b % bits;
    return (bb_gray(symbols[2*k+axis]) >> (bits - 1 - i)) & 1;
  endfunction

  // LLR section recomputed from the model's leaf list, and the sign rule
  function automatic void check_llrs(lane_item item);
    int leaf_symbols[K][BB_ROWS];
    int leaves = item.n_valid[LEVELS-1];
    logic [BB_LLR_BITS-1:0] expected = '0;
    bb_settings_t settings = item.req.settings;
    for (int n = 0; n < leaves; n++) trace_path(item, n, leaf_symbols[n]);
    if (!llr_zeroed(item.req)) begin
      for (int k = 0; k < int'(item.req.n_streams); k++) begin
        int user = int'(item.req.perm[k]);
        int bits = stream_bits(item.req, k);
        if (item.req.zero_diag[k]) continue;
        for (int b = 0; b < 2 * bits; b++) begin
          int slot = BB_SLOTS_PER_STREAM * user + b;
          int best = path_bit(item.req, leaf_symbols[0], k, b);
          int magnitude = settings.clip;
          int llr;
          logic signed [7:0] prior_llr = item.req.prior[8*slot+:8];
          for (int n = 1; n < leaves; n++) begin
            if (path_bit(item.req, leaf_symbols[n], k, b) != best) begin
              magnitude = (metric_key(item.metrics[LEVELS-1], n) -
                           metric_key(item.metrics[LEVELS-1], 0)) >>> settings.llr_shift;
              if (magnitude > 127) magnitude = 127;
              if (magnitude < 1) magnitude = 1;
              break;
            end
          end
          llr = (best == 0) ? magnitude : -magnitude;
          if (settings.llr_extrinsic) begin
            llr = llr - int'(prior_llr);
            if (llr > 127) llr = 127;
            if (llr < -127) llr = -127;
          end else begin
            logic signed [7:0] seen = item.rsp.llr[8*slot+:8];
            if (!(seen == 0 && settings.clip == 0) && ((seen > 0) != (best == 0) || seen == 0))
              model_fail(item, $sformatf(
                         "slot %0d LLR %0d against best-path bit %0d", slot, seen, best));
            signs_checked++;
          end
          expected[8*slot+:8] = 8'(llr);
        end
      end
      paths_checked++;
    end
    if (expected !== item.rsp.llr) begin
      for (int slot = 0; slot < BB_SLOTS; slot++) begin
        if (expected[8*slot+:8] !== item.rsp.llr[8*slot+:8])
          model_fail(item, $sformatf(
                     "slot %0d LLR %0d, recomputed from the leaf list %0d",
                     slot,
                     $signed(
                         item.rsp.llr[8*slot+:8]
                     ),
                     $signed(
                         expected[8*slot+:8]
                     )
                     ));
      end
    end
    llrs_recomputed++;
    if (item.rsp.meta !== item.req.meta) model_fail(item, "meta not passed through");
  endfunction

  function automatic lane_item predict(string name, bb_lane_req_t req);
    lane_item item = new();
    bit [$bits(bb_lane_req_t)-1:0] req_bits = req;
    bit [$bits(bb_lane_rsp_t)-1:0] rsp_bits;
    // the model always returns lists of the largest K
    bit [BB_K_MAX*REC_W-1:0] rec_bits;
    bit [BB_K_MAX*METRIC_ENTRY_W-1:0] metric_bits;
    item.name = name;
    item.id   = vectors_sent;
    item.req  = req;
    bb_model_lane(req_bits, rsp_bits);
    item.rsp = rsp_bits;
    for (int t = 1; t <= LEVELS; t++) begin
      item.n_valid[t-1] = bb_model_lane_stage(t, rec_bits, metric_bits);
      item.recs[t-1] = rec_bits[K*REC_W-1:0];
      item.metrics[t-1] = metric_bits[K*METRIC_ENTRY_W-1:0];
    end
    check_tree(item);
    if (!llr_zeroed(req)) independent_tree(item);
    check_llrs(item);
    return item;
  endfunction

  // The driver works on the falling edge, so that no simulator has to order
  // it against the design's flops at the rising edge.
  task automatic send(lane_item item);
    @(negedge clk);
    while (phase != 1'b0) @(negedge clk);
    in_valid = 1'b1;
    in_req   = item.req;
    sent_q.push_back(item);
    vectors_sent++;
    @(negedge clk);
    in_valid = 1'b0;
    in_req   = '0;
  endtask

  task automatic send_req(string name, bb_lane_req_t req, int gap = 0);
    lane_item item = predict(name, req);
    repeat (gap) @(negedge clk);
    send(item);
  endtask

  // monitor
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (in_valid) begin
        lane_item item;
        if (sent_q.size() == 0) begin
          fail("in_valid without a sent item");
        end else begin
          item = sent_q.pop_front();
          item.in_cycle = cycle;
          flight_q.push_back(item);
          for (int s = 0; s < LEVELS; s++) stage_q[s].push_back(item);
          leaf_q.push_back(item);
        end
      end

      for (int s = 0; s < LEVELS; s++) begin
        if (dut.u_engine.rec_valid[s]) check_level(s);
      end

      if (dut.u_engine.out_valid) check_leaf();

      if (out_valid) check_output();
    end
  end

  function automatic void check_level(int s);
    lane_item item;
    int latency;
    int rho = LEVELS - 1 - s;
    if (stage_q[s].size() == 0) begin
      fail($sformatf("rec_valid[%0d] with no vector in flight", s));
      return;
    end
    item = stage_q[s].pop_front();
    latency = int'(cycle - item.in_cycle);
    if (level_latency[s] < 0) level_latency[s] = latency;
    else if (latency != level_latency[s]) level_latency_bad[s]++;
    // the tree of a not-ready or index-error vector is not specified
    if (llr_zeroed(item.req)) return;
    for (int n = 0; n < item.n_valid[s]; n++) begin
      bb_surv_rec_t seen = dut.u_engine.rec[s][n];
      bb_surv_rec_t want = item.recs[s][n];
      if (seen.parent !== want.parent || (row_present(
              item.req, rho
          ) && seen.symbol !== want.symbol))
        fail($sformatf(
             "%s #%0d stage %0d entry %0d: (parent %0d, symbol %0d), model (%0d, %0d)",
             item.name,
             item.id,
             s + 1,
             n,
             seen.parent,
             seen.symbol,
             want.parent,
             want.symbol
             ));
      else if (!row_present(item.req, rho) && seen.symbol !== want.symbol)
        passthrough_symbol_diffs++;
      survivors_checked++;
    end
    lists_checked++;
  endfunction

  function automatic void check_leaf();
    lane_item item;
    if (leaf_q.size() == 0) begin
      fail("engine out_valid with no vector in flight");
      return;
    end
    item = leaf_q.pop_front();
    if (leaf_latency < 0) leaf_latency = int'(cycle - item.in_cycle);
    else if (leaf_latency != int'(cycle - item.in_cycle)) leaf_latency_bad++;
    if (llr_zeroed(item.req)) return;
    for (int n = 0; n < K; n++) begin
      bb_surv_t seen = dut.u_engine.out_list[n];
      metric_list_t want = item.metrics[LEVELS-1];
      bit want_valid = n < item.n_valid[LEVELS-1];
      if (seen.valid !== want_valid || (want_valid && (int'(seen.c) != metric_c(
              want, n
          ) || int'(seen.a) != metric_a(
              want, n
          ))))
        fail($sformatf(
             "%s #%0d leaf %0d: valid %0b c %0d a %0d, model valid %0b c %0d a %0d",
             item.name,
             item.id,
             n,
             seen.valid,
             seen.c,
             seen.a,
             want_valid,
             metric_c(
                 want, n
             ),
             metric_a(
                 want, n
             )
             ));
    end
    leaf_lists_checked++;
  endfunction

  function automatic void check_output();
    lane_item item;
    int latency;
    if (flight_q.size() == 0) begin
      fail("out_valid with no vector in flight");
      return;
    end
    item = flight_q.pop_front();
    latency = int'(cycle - item.in_cycle);
    if (lane_latency < 0) lane_latency = latency;
    if (latency != LANE_LAT)
      fail($sformatf(
           "%s #%0d left after %0d cycles, expected %0d", item.name, item.id, latency, LANE_LAT
           ));
    if (out_rsp.meta !== item.rsp.meta)
      fail($sformatf("%s #%0d meta %h, model %h", item.name, item.id, out_rsp.meta, item.rsp.meta));
    for (int slot = 0; slot < BB_SLOTS; slot++) begin
      if (out_rsp.llr[8*slot+:8] !== item.rsp.llr[8*slot+:8])
        fail($sformatf(
             "%s #%0d slot %0d LLR %0d, model %0d",
             item.name,
             item.id,
             slot,
             $signed(
                 out_rsp.llr[8*slot+:8]
             ),
             $signed(
                 item.rsp.llr[8*slot+:8]
             )
             ));
    end
    outputs_checked++;
  endfunction

  // stimulus builders
  function automatic bb_settings_t make_settings(bit linf, bit extrinsic, int shift = 2,
                                                 int clip = 127, int scale = 2);
    bb_settings_t settings;
    settings.norm_linf = linf;
    settings.llr_extrinsic = extrinsic;
    settings.llr_shift = 4'(shift);
    settings.clip = 7'(clip);
    settings.apriori_scale = 3'(scale);
    return settings;
  endfunction

  function automatic bb_meta_t random_meta(bb_rng rng);
    bb_meta_t meta = '0;
    meta.subcarrier = BB_SC_W'(rng.below(4096));
    meta.symbol = BB_SYM_W'(rng.below(4096));
    meta.pkt_id = BB_PKT_W'(rng.below(256));
    meta.last = rng.chance(10);
    return meta;
  endfunction

  // One realistic vector: channel through the QR, y through the rotation
  function automatic bb_lane_req_t channel_req(bb_rng rng, int n_streams,
                                               logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods,
                                               bb_settings_t settings, bit with_prior, real snr_db);
    bb_channel channel = new();
    bb_vec_t vec = '0;
    int idx[BB_STREAMS][2];
    for (int j = 0; j < BB_STREAMS; j++) begin
      for (int axis = 0; axis < 2; axis++)
      idx[j][axis] = (j < n_streams) ? rng.below(1 << bb_axis_bits(mods[j])) : 0;
    end
    channel.randomize_channel(rng, n_streams, mods, snr_db);
    vec.y = channel.receive(rng, idx);
    vec.meta = random_meta(rng);
    if (with_prior) begin
      vec.prior = bb_random_prior(rng, n_streams, mods, idx);
      vec.meta.flags.apriori_used = 1'b1;
    end
    vec.settings = settings;
    vec.n_streams = 3'(n_streams);
    vec.g = channel.g;
    vec.g_exp = channel.g_exp;
    vec.read_en = 1'b1;
    return rotate(vec, sorted_qr(channel.qr_req(1'b0, vec.meta.subcarrier)));
  endfunction

  function automatic real snr_for(logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods, int n_streams,
                                  bb_rng rng);
    int densest = 0;
    for (int j = 0; j < n_streams; j++) if (int'(mods[j]) > densest) densest = int'(mods[j]);
    return 8.0 + 6.5 * real'(densest) + real'(rng.range(-4, 4));
  endfunction

  // Lane request built directly from R and y~, with the user order rotated
  // against the sorted order. The rotation model still lays out the a-priori
  // levels for the given prior.
  function automatic bb_lane_req_t direct_req(
      int n_streams, logic [BB_STREAMS-1:0][BB_MOD_W-1:0] sorted_mods, int rotation,
      logic [BB_STREAMS-1:0][BB_R_W-1:0] r_diag, logic [BB_OFFDIAG-1:0][2*BB_R_W-1:0] r_off,
      logic [BB_ROWS-1:0][BB_RES_W-1:0] ytil, bb_settings_t settings, logic [BB_LLR_BITS-1:0] prior,
      bb_meta_t meta);
    bb_chan_row_t row = '0;
    bb_vec_t vec = '0;
    bb_lane_req_t req;
    for (int k = 0; k < BB_STREAMS; k++) begin
      row.perm[k] = (k < n_streams) ? 2'((k + rotation) % n_streams) : 2'(k);
      if (k < n_streams) begin
        row.mods[k] = sorted_mods[k];
        row.r_diag[k] = r_diag[k];
        row.zero_diag[k] = (r_diag[k] == 0);
      end
    end
    row.r_off = r_off;
    vec.prior = prior;
    vec.meta = meta;
    vec.meta.flags.apriori_used = (prior != 0);
    vec.settings = settings;
    vec.n_streams = 3'(n_streams);
    vec.g = 16'd256;
    vec.read_en = 1'b1;
    req = rotate(vec, row);
    req.ytil = ytil;
    return req;
  endfunction

  // cases
  task automatic random_sweep();
    bb_rng rng = new(bb_seed("lane_sweep", run_seed));
    for (int mod = 0; mod <= int'(BB_MOD_MAX); mod++) begin
      for (int n_streams = 1; n_streams <= 4; n_streams++) begin
        for (int mode = 0; mode < 8; mode++) begin
          logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods = '0;
          bb_settings_t settings = make_settings(mode[0], mode[1]);
          for (int j = 0; j < n_streams; j++) mods[j] = BB_MOD_W'(mod);
          for (int r = 0; r < reps; r++) begin
            send_req($sformatf(
                     "sweep_m%0d_s%0d_%s_%s_%s",
                     mod,
                     n_streams,
                     mode[0] ? "linf" : "l2",
                     mode[1] ? "extr" : "apost",
                     mode[2] ? "prior" : "noprior"
                     ), channel_req(
                     rng, n_streams, mods, settings, mode[2], snr_for(mods, n_streams, rng)));
          end
        end
      end
    end
  endtask

  task automatic random_mixed(int count);
    bb_rng rng = new(bb_seed("lane_mixed", run_seed));
    for (int v = 0; v < count; v++) begin
      int n_streams = rng.range(1, 4);
      logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods = '0;
      bb_settings_t settings;
      bit with_prior;
      int gap;
      // one draw per statement, so every simulator draws in the same order
      settings.norm_linf = rng.chance(50);
      settings.llr_extrinsic = rng.chance(50);
      settings.llr_shift = 4'(rng.range(0, 15));
      settings.clip = 7'(rng.range(0, 127));
      settings.apriori_scale = 3'(rng.range(0, 7));
      for (int j = 0; j < n_streams; j++) mods[j] = bb_random_mod(rng);
      with_prior = rng.chance(50);
      gap = rng.chance(30) ? rng.range(1, 7) : 0;
      send_req("mixed", channel_req(
               rng, n_streams, mods, settings, with_prior, snr_for(mods, n_streams, rng)), gap);
    end
  endtask

  // b on every row at a midpoint or at zero, so children and keys tie
  task automatic exact_ties();
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods = {4{BB_QAM16}};
    int rotation = 0;
    logic [BB_STREAMS-1:0][BB_R_W-1:0] r_diag = {BB_STREAMS{BB_R_W'(R_ONE)}};
    logic [BB_OFFDIAG-1:0][2*BB_R_W-1:0] r_off = '0;
    logic [BB_ROWS-1:0][BB_RES_W-1:0] ytil;
    bb_meta_t meta = '0;
    for (int rho = 0; rho < BB_ROWS; rho++) begin
      case (rho % 3)
        0: ytil[rho] = BB_RES_W'(2 * R_ONE);
        1: ytil[rho] = '0;
        default: ytil[rho] = BB_RES_W'(-2 * R_ONE);
      endcase
    end
    for (int linf = 0; linf < 2; linf++) begin
      for (int n_streams = 1; n_streams <= 4; n_streams++) begin
        for (int shift = 0; shift <= 2; shift += 2) begin
          send_req($sformatf("tie_16qam_s%0d_%s", n_streams, linf ? "linf" : "l2"), direct_req(
                   n_streams,
                   mods,
                   rotation,
                   r_diag,
                   r_off,
                   ytil,
                   make_settings(
                       linf, 0, shift
                   ),
                   '0,
                   meta
                   ));
        end
      end
      // the same ties with off-diagonal terms
      r_off = {BB_OFFDIAG{BB_R_W'(R_ONE / 2), BB_R_W'(R_ONE)}};
      send_req($sformatf("tie_16qam_off_%s", linf ? "linf" : "l2"), direct_req(
               4, mods, rotation, r_diag, r_off, ytil, make_settings(linf, 0), '0, meta));
      r_off = '0;
    end
  endtask

  task automatic zero_diagonal();
    bb_rng rng = new(bb_seed("lane_zero_diag", run_seed));
    int rotation = 2;
    logic [BB_OFFDIAG-1:0][2*BB_R_W-1:0] r_off;
    logic [BB_ROWS-1:0][BB_RES_W-1:0] ytil;
    logic [BB_LLR_BITS-1:0] prior;
    bb_meta_t meta;
    for (int v = 0; v < 12; v++) begin
      logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;
      logic [BB_STREAMS-1:0][BB_R_W-1:0] r_diag;
      int n_streams = (v % 4) + 1;
      for (int k = 0; k < BB_STREAMS; k++) begin
        mods[k]   = bb_random_mod(rng);
        r_diag[k] = BB_R_W'(rng.range(R_ONE / 4, 8 * R_ONE));
      end
      r_diag[rng.below(n_streams)] = '0;
      if (v >= 8) r_diag = '0;
      for (int i = 0; i < BB_OFFDIAG; i++) begin
        r_off[i][BB_R_W-1:0]        = BB_R_W'(rng.range(-3 * R_ONE, 3 * R_ONE));
        r_off[i][2*BB_R_W-1:BB_R_W] = BB_R_W'(rng.range(-3 * R_ONE, 3 * R_ONE));
      end
      for (int rho = 0; rho < BB_ROWS; rho++) begin
        ytil[rho] = BB_RES_W'(rng.range(-80 * R_ONE, 80 * R_ONE));
      end
      prior = rng.chance(50) ? {BB_SLOTS{8'sd60}} : '0;
      meta  = random_meta(rng);
      send_req(
          "zero_diag", direct_req(
          n_streams, mods, rotation, r_diag, r_off, ytil, make_settings(v[0], v[1]), prior, meta));
    end
    // a zero channel column through the QR
    for (int v = 0; v < 6; v++) begin
      bb_channel channel = new();
      bb_vec_t vec = '0;
      int idx[BB_STREAMS][2];
      logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;
      int n_streams = (v % 3) + 2;
      for (int k = 0; k < BB_STREAMS; k++) mods[k] = (k < n_streams) ? bb_random_mod(rng) : '0;
      foreach (idx[j, axis])
      idx[j][axis] = (j < n_streams) ? rng.below(1 << bb_axis_bits(mods[j])) : 0;
      channel.randomize_channel(rng, n_streams, mods, 25.0);
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        channel.h_re[i][v%n_streams] = 0.0;
        channel.h_im[i][v%n_streams] = 0.0;
      end
      vec.y = channel.receive(rng, idx);
      vec.meta = random_meta(rng);
      vec.settings = make_settings(v[0], 0);
      vec.n_streams = 3'(n_streams);
      vec.g = channel.g;
      vec.g_exp = channel.g_exp;
      vec.read_en = 1'b1;
      send_req("zero_column_qr", rotate(vec, sorted_qr(channel.qr_req(1'b1, 12'd7))));
    end
  endtask

  // y~ at the residual limits, large R, saturating residuals and metrics
  task automatic full_scale();
    bb_rng rng = new(bb_seed("lane_full_scale", run_seed));
    int rotation = 1;
    int shift;
    int scale;
    logic [BB_LLR_BITS-1:0] prior;
    bb_meta_t meta;
    for (int v = 0; v < 16; v++) begin
      logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;
      logic [BB_STREAMS-1:0][BB_R_W-1:0] r_diag;
      logic [BB_OFFDIAG-1:0][2*BB_R_W-1:0] r_off;
      logic [BB_ROWS-1:0][BB_RES_W-1:0] ytil;
      int n_streams = (v < 8) ? 4 : rng.range(1, 4);
      for (int k = 0; k < BB_STREAMS; k++) begin
        mods[k] = (v <= int'(BB_MOD_MAX)) ? BB_MOD_W'(v) : bb_random_mod(rng);
        case (rng.below(
            3
        ))
          0: r_diag[k] = BB_R_W'(R_MAX);
          1: r_diag[k] = BB_R_W'(1);
          default: r_diag[k] = BB_R_W'(rng.range(1, R_MAX));
        endcase
      end
      for (int i = 0; i < BB_OFFDIAG; i++) begin
        logic [BB_R_W-1:0] re = rng.chance(50) ? BB_R_W'(R_MAX) : BB_R_W'(-R_MAX - 1);
        logic [BB_R_W-1:0] im = rng.chance(50) ? BB_R_W'(R_MAX) : BB_R_W'(-R_MAX - 1);
        r_off[i] = {im, re};
      end
      for (int rho = 0; rho < BB_ROWS; rho++) begin
        ytil[rho] = rng.chance(50) ? BB_RES_W'(RES_MAX) : BB_RES_W'(-RES_MAX - 1);
      end
      shift = rng.range(0, 15);
      scale = rng.range(0, 7);
      prior = rng.chance(50) ? {BB_SLOTS{8'sh81}} : '0;
      meta  = random_meta(rng);
      send_req("full_scale", direct_req(
               n_streams,
               mods,
               rotation,
               r_diag,
               r_off,
               ytil,
               make_settings(
                   v[0], v[1], shift, 127, scale
               ),
               prior,
               meta
               ));
    end
  endtask

  // A strong prior for the lowest point on both axes while y~ sits two
  // points below the highest (s = +29 at 1024-QAM, +61 at 4096-QAM), so the
  // lowest point would win but is not among the nearest points of the window.
  task automatic contrary_prior(logic [BB_MOD_W-1:0] mod);
    int r = R_ONE / 4;
    int bits = bb_axis_bits(mod);
    int top = (1 << bits) - 1;
    int nearest_low = (1 << bits) - BB_CFG_PRODUCT.window;
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods = {BB_STREAMS{mod}};
    int rotation = 0;
    logic [BB_STREAMS-1:0][BB_R_W-1:0] r_diag = {BB_STREAMS{BB_R_W'(r)}};
    logic [BB_OFFDIAG-1:0][2*BB_R_W-1:0] r_off = '0;
    logic [BB_ROWS-1:0][BB_RES_W-1:0] ytil;
    logic [BB_LLR_BITS-1:0] prior = {BB_SLOTS{8'sd127}};
    for (int rho = 0; rho < BB_ROWS; rho++) ytil[rho] = BB_RES_W'((top - 2) * r);
    for (int n_streams = 1; n_streams <= 2; n_streams++) begin
      for (int mode = 0; mode < 4; mode++) begin
        lane_item item = predict(
            $sformatf(
                "contrary_prior_m%0d_s%0d", mod, n_streams
            ),
            direct_req(
                n_streams,
                mods,
                rotation,
                r_diag,
                r_off,
                ytil,
                make_settings(
                    mode[0], mode[1], 2, 127, 7
                ),
                prior,
                '0)
        );
        // the path of lowest points: e = (2 top - 2) r on every row, no a-priori cost
        longint q = longint'((2 * top - 2) * r) >> 2;
        int row_cost = int'((q * q) >> 12);
        int outside_key = mode[0] ? row_cost : 2 * n_streams * row_cost;
        for (int t = LEVELS - 2 * n_streams + 1; t <= LEVELS; t++) begin
          for (int n = 0; n < item.n_valid[t-1]; n++) begin
            if (int'(item.recs[t-1][n].symbol) < nearest_low)
              model_fail(
                  item, $sformatf(
                  "stage %0d keeps point %0d outside the nearest", t, item.recs[t-1][n].symbol));
          end
        end
        if (metric_key(item.metrics[LEVELS-1], 0) <= outside_key)
          model_fail(item, $sformatf(
                     "best key %0d, not above the outside path's %0d",
                     metric_key(
                         item.metrics[LEVELS-1], 0
                     ),
                     outside_key
                     ));
        send(item);
      end
    end
  endtask

  // not-ready and index-error vectors through the rotation
  task automatic flagged_vectors();
    bb_rng rng = new(bb_seed("lane_flagged", run_seed));
    for (int v = 0; v < 4; v++) begin
      bb_vec_t vec = '0;
      for (int i = 0; i < BB_ANTENNAS; i++) vec.y[i] = 32'(rng.next());
      vec.meta = random_meta(rng);
      vec.meta.flags.not_ready = !v[0];
      vec.meta.flags.index_err = v[0];
      vec.settings = make_settings(v[1], 0);
      vec.n_streams = 3'(rng.range(1, 4));
      vec.g = 16'd300;
      vec.read_en = 1'b0;
      send_req("flagged", rotate(vec, '0));
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", run_seed));
    void'($value$plusargs("reps=%d", reps));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    bb_model_config(K_BEST, WINDOW, BB_CFG_PRODUCT.subcarriers, BB_CFG_PRODUCT.desc_depth);
    foreach (level_latency[s]) begin
      level_latency[s] = -1;
      level_latency_bad[s] = 0;
    end
    // Release reset just after a rising edge, as the reset synchronizer does
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(negedge clk);

    exact_ties();
    contrary_prior(BB_QAM1024);
    contrary_prior(BB_QAM4096);
    zero_diagonal();
    full_scale();
    flagged_vectors();
    random_sweep();
    random_mixed(40 * reps);

    repeat (DRAIN_CYCLES) @(negedge clk);
    report();
  end

  task automatic report();
    $display("lane: K = %0d, window %0d, %0d vectors sent, %0d outputs compared", K, WINDOW,
             vectors_sent, outputs_checked);
    $display("lane: %0d survivor lists (%0d survivors) and %0d leaf lists compared", lists_checked,
             survivors_checked, leaf_lists_checked);
    $display("lane: %0d best paths traced, %0d LLR signs checked, %0d LLR sets recomputed",
             paths_checked, signs_checked, llrs_recomputed);
    $display("lane: %0d survivor trees recomputed independently of the model", trees_recomputed);
    $display("lane: %0d vectors with equal keys in a list, %0d pass-through symbol differences",
             tie_lists, passthrough_symbol_diffs);
    for (int s = 0; s < LEVELS; s++) begin
      $display("lane: stage %0d records at %0d cycles after input (%0d vectors off)", s + 1,
               level_latency[s], level_latency_bad[s]);
      if (level_latency_bad[s] != 0) fail($sformatf("stage %0d latency varies", s + 1));
      if (level_latency[s] < 0 && lists_checked > 0) fail($sformatf("stage %0d never seen", s + 1));
    end
    $display("lane: engine leaf list at %0d cycles after input (%0d vectors off)", leaf_latency,
             leaf_latency_bad);
    if (leaf_latency_bad != 0) fail("engine leaf latency varies");
    $display("lane: output at %0d cycles after input (specification %0d)", lane_latency,
             LANE_LAT);
    if (outputs_checked != vectors_sent) fail("not every vector left the lane");
    if (sent_q.size() + flight_q.size() + leaf_q.size() != 0) fail("vectors left in flight");
    foreach (stage_q[s])
      if (stage_q[s].size() != 0) fail($sformatf("stage %0d records missing", s + 1));
    if (vectors_sent == 0 || lists_checked == 0) fail("nothing was checked");
    $display("lane: %0d design mismatches, %0d model inconsistencies", errors, model_errors);
    if (errors + model_errors == 0) begin
      $display("PASS bb_lane_tb");
      $finish;
    end else begin
      $display("FAIL bb_lane_tb");
      $fatal(1, "bb_lane_tb failed");
    end
  endtask

endmodule
