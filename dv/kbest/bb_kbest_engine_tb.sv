// K-best engine testbench against brute-force expected lists
module bb_kbest_engine_tb #(
    parameter int unsigned K_BEST = 16,
    parameter int unsigned WINDOW = 16,
    parameter int unsigned LEVEL_LATENCY = bb_pkg::BB_CFG_PRODUCT.level_latency
);
  import bb_pkg::*;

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
  localparam int K = CFG.k;
  localparam int Levels = CFG.levels;
  localparam int MaxVecs = 4096;
  localparam int Latency = bb_engine_latency(CFG);

  typedef struct {
    bb_lane_req_t req;
    int           rec_valid[Levels][K];
    int           rec_parent[Levels][K];
    int           rec_symbol[Levels][K];
    int           leaf_valid[K];
    int           leaf_c[K];
    int           leaf_a[K];
  } case_t;

  logic clk;
  logic rst_n;
  logic phase;
  logic in_valid;
  bb_lane_req_t in_req;
  logic out_valid;
  bb_surv_t [K-1:0] out_list;
  logic [Levels-1:0] rec_valid;
  bb_surv_rec_t [Levels-1:0][K-1:0] rec;

  bb_kbest_engine #(
      .CFG  (CFG),
      .req_t(bb_lane_req_t)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .phase    (phase),
      .in_valid (in_valid),
      .in_req   (in_req),
      .out_valid(out_valid),
      .out_list (out_list),
      .rec_valid(rec_valid),
      .rec      (rec)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // phase holds in reset and toggles every cycle after it, as in the top
  initial phase = 1'b0;
  always @(posedge clk) if (rst_n) phase <= !phase;

  case_t cases[MaxVecs];
  int    vec_count;
  int    errors;
  int    checked_levels;
  int    checked_leaves;

  // read stimulus and expected lists
  task automatic load(input string path);
    int    fd;
    /* verilator lint_off UNUSEDSIGNAL */  // file words are wider than the fields
    int    value;
    string header;
    /* verilator lint_on UNUSEDSIGNAL */
    int    file_k;
    int    file_window;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fgets(header, fd));
    if ($fscanf(fd, "%d %d %d", file_k, file_window, vec_count) != 3) begin
      $fatal(1, "%s has no size line", path);
    end
    if (file_k != K || file_window != int'(WINDOW)) begin
      $fatal(1, "%s holds lists of K = %0d, window %0d; the bench is built for K = %0d, window %0d",
             path, file_k, file_window, K, WINDOW);
    end
    if (vec_count <= 0 || vec_count > MaxVecs) $fatal(1, "bad vector count %0d", vec_count);
    for (int v = 0; v < vec_count; v++) begin
      bb_lane_req_t req;
      req = '0;
      for (int row = 0; row < BB_ROWS; row++) begin
        void'($fscanf(fd, "%d", value));
        req.ytil[row] = BB_RES_W'(value);
      end
      for (int k = 0; k < BB_STREAMS; k++) begin
        void'($fscanf(fd, "%d", value));
        req.r_diag[k] = BB_R_W'(value);
      end
      for (int idx = 0; idx < BB_OFFDIAG; idx++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        int re;
        int im;
        /* verilator lint_on UNUSEDSIGNAL */
        void'($fscanf(fd, "%d %d", re, im));
        req.r_off[idx] = {BB_R_W'(im), BB_R_W'(re)};
      end
      for (int k = 0; k < BB_STREAMS; k++) begin
        void'($fscanf(fd, "%d", value));
        req.mods[k] = BB_MOD_W'(value);
      end
      for (int k = 0; k < BB_STREAMS; k++) begin
        void'($fscanf(fd, "%d", value));
        req.zero_diag[k] = value[0];
      end
      void'($fscanf(fd, "%d", value));
      req.n_streams = 3'(value);
      for (int row = 0; row < BB_ROWS; row++) begin
        for (int i = 0; i < BB_BITS_AXIS; i++) begin
          void'($fscanf(fd, "%d", value));
          req.level_prior[row][BB_LLR_W*i+:BB_LLR_W] = BB_LLR_W'(value);
        end
      end
      void'($fscanf(fd, "%d", value));
      req.settings.norm_linf = value[0];
      void'($fscanf(fd, "%d", value));
      req.settings.apriori_scale = 3'(value);
      cases[v].req = req;
      for (int t = 0; t < Levels; t++) begin
        for (int n = 0; n < K; n++) begin
          void'($fscanf(
              fd,
              "%d %d %d",
              cases[v].rec_valid[t][n],
              cases[v].rec_parent[t][n],
              cases[v].rec_symbol[t][n]
          ));
        end
      end
      for (int n = 0; n < K; n++) begin
        if ($fscanf(
                fd, "%d %d %d", cases[v].leaf_valid[n], cases[v].leaf_c[n], cases[v].leaf_a[n]
            ) != 3) begin
          $fatal(1, "stimulus file ends early at vector %0d", v);
        end
      end
    end
    $fclose(fd);
  endtask

  // vectors in flight, oldest first, per level
  int issued[$];
  int level_queue[Levels][$];

  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        for (int t = 0; t < Levels; t++) begin
          if (rec_valid[t]) begin
            int v;
            if (level_queue[t].size() == 0) begin
              $error("level %0d record without a vector", t + 1);
              errors++;
            end else begin
              v = level_queue[t].pop_front();
              for (int n = 0; n < K; n++) begin
                if (cases[v].rec_valid[t][n] != 0
                  && (int'(rec[t][n].parent) != cases[v].rec_parent[t][n]
                      || int'(rec[t][n].symbol) != cases[v].rec_symbol[t][n])) begin
                  $error(
                      "vector %0d level %0d survivor %0d: parent %0d symbol %0d, expected %0d %0d",
                      v, t + 1, n, rec[t][n].parent, rec[t][n].symbol, cases[v].rec_parent[t][n],
                      cases[v].rec_symbol[t][n]);
                  errors++;
                end
              end
              checked_levels++;
              if (t == Levels - 1) begin
                if (!out_valid) begin
                  $error("leaf list missing with the last record");
                  errors++;
                end
                for (int n = 0; n < K; n++) begin
                  if (int'(out_list[n].valid) != cases[v].leaf_valid[n]
                    || (cases[v].leaf_valid[n] != 0
                        && (int'(out_list[n].c) != cases[v].leaf_c[n]
                            || int'(out_list[n].a) != cases[v].leaf_a[n]))) begin
                    $error("vector %0d leaf %0d: valid %0d c %0d a %0d, expected %0d %0d %0d", v,
                           n, out_list[n].valid, out_list[n].c, out_list[n].a,
                           cases[v].leaf_valid[n], cases[v].leaf_c[n], cases[v].leaf_a[n]);
                    errors++;
                  end
                end
                checked_leaves++;
              end else begin
                level_queue[t+1].push_back(v);
              end
            end
          end
        end
        if (in_valid) level_queue[0].push_back(issued.pop_front());
      end
    end

  initial begin
    string path;
    int    seed;
    int    v;
    errors         = 0;
    checked_levels = 0;
    checked_leaves = 0;
    if (!$value$plusargs("cases=%s", path)) path = "build/kbest/kbest_cases.txt";
    if (!$value$plusargs("gaps=%d", seed)) seed = 1;
    load(path);

    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_req   = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // vectors go in phase-low cycles
    v = 0;
    while (v < vec_count) begin
      @(posedge clk);
      if (phase) begin
        // some slots stay empty when gaps are asked for
        if (seed == 0 || ($urandom % 5) != 0) begin
          in_valid <= 1'b1;
          in_req   <= cases[v].req;
          issued.push_back(v);
          v++;
        end else begin
          in_valid <= 1'b0;
          in_req   <= '0;
        end
      end else begin
        in_valid <= 1'b0;
        in_req   <= '0;
      end
    end
    repeat (Latency + 4) begin
      @(posedge clk);
      in_valid <= 1'b0;
    end

    if (checked_leaves != vec_count || checked_levels != vec_count * Levels) begin
      $error("checked %0d leaf lists and %0d level lists of %0d vectors", checked_leaves,
             checked_levels, vec_count);
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: K = %0d, window %0d, %0d vectors, %0d level lists checked", K, WINDOW,
             vec_count, checked_levels);
    $finish;
  end

endmodule
