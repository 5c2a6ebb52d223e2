// Lane unit bench: survivor memory, LLR unit and context buffers against precomputed cases
module bb_lane_units_tb;
  import bb_pkg::*;

  localparam int unsigned WORDS = 27;
  localparam int unsigned MAX_CASES = 1024;
  localparam int unsigned CTX_WORD = 24;
  localparam int unsigned PRIOR_WORD = 25;
  localparam int unsigned EXPECT_WORD = 26;
  localparam int unsigned PASSES = 3;

  typedef struct packed {
    logic [BB_STREAMS-1:0][1:0]          perm;
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;
    logic [BB_STREAMS-1:0]               zero_diag;
    logic [2:0]                          n_streams;
    bb_settings_t                        settings;
    bb_meta_t                            meta;
  } case_ctx_t;

  typedef struct {
    int unsigned index;
    longint      cycle;
    bb_meta_t    meta;
  } sent_t;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           phase = 1'b0;
  logic                           in_valid = 1'b0;
  bb_lane_req_t                   in_req = '0;
  logic                           out_valid;
  bb_lane_rsp_t                   out_rsp;

  logic         [BB_LLR_BITS-1:0] cases           [1 + WORDS * MAX_CASES];
  int unsigned                    case_count;
  longint                         cycle = 0;
  sent_t                          sent            [                    $];
  int unsigned                    sent_count = 0;
  int unsigned                    checked = 0;
  int unsigned                    failures = 0;

  always #1 clk = !clk;

  bb_lane #(
      .CFG  (BB_CFG_PRODUCT),
      .req_t(bb_lane_req_t),
      .rsp_t(bb_lane_rsp_t)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .phase    (phase),
      .in_valid (in_valid),
      .in_req   (in_req),
      .out_valid(out_valid),
      .out_rsp  (out_rsp)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    phase <= !phase;
  end

  // a vector for the cycle after this edge
  task automatic offer(input int unsigned index);
    case_ctx_t ctx;
    ctx = case_ctx_t'(cases[1+WORDS*index+CTX_WORD]);
    in_req           <= '0;
    in_req.perm      <= ctx.perm;
    in_req.mods      <= ctx.mods;
    in_req.zero_diag <= ctx.zero_diag;
    in_req.n_streams <= ctx.n_streams;
    in_req.settings  <= ctx.settings;
    in_req.meta      <= ctx.meta;
    in_req.prior     <= cases[1+WORDS*index+PRIOR_WORD];
    in_valid         <= 1'b1;
    sent.push_back('{index: index, cycle: cycle + 1, meta: ctx.meta});
    sent_count++;
  endtask

  // scoreboard
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (sent.size() == 0) begin
        $error("output with no vector in flight");
        failures++;
      end else begin
        sent_t head;
        logic [BB_LLR_BITS-1:0] expect_llr;
        head = sent.pop_front();
        expect_llr = cases[1+WORDS*head.index+EXPECT_WORD];
        checked++;
        if (cycle - head.cycle != BB_LANE_LAT) begin
          $error("case %0d: latency %0d, expected %0d", head.index, cycle - head.cycle,
                 BB_LANE_LAT);
          failures++;
        end
        if (out_rsp.meta !== head.meta) begin
          $error("case %0d: meta %h, sent %h", head.index, out_rsp.meta, head.meta);
          failures++;
        end
        if (out_rsp.llr !== expect_llr) begin
          failures++;
          $error("case %0d: LLRs differ", head.index);
          for (int s = 0; s < BB_SLOTS; s++) begin
            if (out_rsp.llr[8*s+:8] !== expect_llr[8*s+:8]) begin
              $display("  slot %0d: got %0d expected %0d", s, $signed(out_rsp.llr[8*s+:8]),
                       $signed(expect_llr[8*s+:8]));
            end
          end
        end
      end
    end
  end

  initial begin
    string case_file;
    if (!$value$plusargs("cases=%s", case_file)) begin
      case_file = "dv/tests/cases/lane_llr_traceback.hex";
    end
    $readmemh(case_file, cases);
    case_count = int'(cases[0]);
    if (case_count == 0 || case_count > MAX_CASES) begin
      $fatal(1, "case file missing or malformed: %0d cases", case_count);
    end

    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // pass 0 at the full rate, later passes with random gaps
    for (int unsigned pass = 0; pass < PASSES; pass++) begin
      int unsigned index;
      index = 0;
      while (index < case_count) begin
        @(posedge clk);
        in_valid <= 1'b0;
        if (phase && (pass == 0 || $urandom_range(3) != 0)) begin
          offer(index);
          index++;
        end
      end
      @(posedge clk);
      in_valid <= 1'b0;
    end

    repeat (BB_LANE_LAT + 10) @(posedge clk);
    if (checked != sent_count || sent.size() != 0) begin
      $error("%0d vectors sent, %0d checked", sent_count, checked);
      failures++;
    end
    if (failures != 0 || checked == 0) begin
      $fatal(1, "lane units: %0d failures in %0d vectors", failures, checked);
    end
    $display("PASS lane units: %0d vectors checked", checked);
    $finish;
  end

endmodule
