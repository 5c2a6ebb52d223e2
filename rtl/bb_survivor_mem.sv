// Survivor memory and traceback of one detection lane
//
// Every tree level but the leaf keeps the K (parent, symbol) records of each
// vector in flight in its own one-port RAM, written in the phase-low cycle the
// engine strobes them and read back in a phase-high cycle around the leaf. At
// the leaf the K parent pointers are followed back through the levels, two per
// cycle, which rebuilds the PAM index of every row for each final survivor.
module bb_survivor_mem
  import bb_pkg::*;
#(
    parameter bb_cfg_t CFG = BB_CFG_PRODUCT
) (
    input  logic                                                         clk,
    /* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset too
    input  logic                                                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                         phase,
    input  logic         [CFG.levels-1:0]                                rec_valid,
    input  bb_surv_rec_t [CFG.levels-1:0][  CFG.k-1:0]                   rec,
    output logic                                                         path_valid,
    output logic         [     CFG.k-1:0][BB_ROWS-1:0][BB_PAM_IDX_W-1:0] path
);

  localparam int unsigned K = CFG.k;
  localparam int unsigned LEVELS = CFG.levels;
  localparam int unsigned MEM_LEVELS = LEVELS - 1;
  localparam int unsigned LEVEL_LAT = CFG.level_latency;
  localparam int unsigned ENGINE_LAT = bb_engine_latency(CFG);
  localparam int unsigned PTR_W = (K > 1) ? $clog2(K) : 1;

  // paths leave BB_LLR_LAT - 3 cycles after the leaf: one capture stage, then
  // two levels per trace stage
  localparam int unsigned TRACE_STAGES = BB_LLR_LAT - 4;

  // fetch strobe taps, counted from the strobe of the level above the leaf
  localparam int unsigned FETCH_TAP = LEVEL_LAT - 1;
  localparam int unsigned TAIL_LEN = FETCH_TAP + 2 * ((TRACE_STAGES - 1) / 2) + 2;

  typedef logic [BB_PAM_IDX_W-1:0] pam_t;
  typedef pam_t [BB_ROWS-1:0] row_path_t;

  // stored record, the parent only as wide as K needs
  typedef struct packed {
    pam_t             symbol;
    logic [PTR_W-1:0] parent;
  } entry_t;

  localparam int unsigned LIST_W = K * $bits(entry_t);

  // trace stage that consumes memory level t (1 .. MEM_LEVELS)
  function automatic int unsigned level_stage(input int unsigned level);
    return (MEM_LEVELS - level) / 2;
  endfunction

  // A one-port RAM can only be read in a phase-high cycle, so a level used in
  // an odd trace stage is read together with the one before and held a cycle.
  function automatic int unsigned level_read_delay(input int unsigned level);
    return 2 * (level_stage(level) / 2);
  endfunction

  // vectors written but not yet read, counted at the write
  function automatic int unsigned level_depth(input int unsigned level);
    return (ENGINE_LAT - 1 + level_read_delay(level) - level * LEVEL_LAT + 1) / 2;
  endfunction

  // elaboration checks
  if (LEVELS < 2 || 2 * TRACE_STAGES < MEM_LEVELS) begin : g_bad_levels
    $error("bb_survivor_mem: %0d levels do not fit the traceback stages", LEVELS);
  end
  if (LEVEL_LAT % 2 != 0) begin : g_bad_level_lat
    $error("bb_survivor_mem: level latency must be even for the phase split");
  end
  if (LEVELS > BB_ROWS || K > (1 << BB_PARENT_W)) begin : g_bad_size
    $error("bb_survivor_mem: configuration exceeds the record fields");
  end

  // fetch timing
  logic [TAIL_LEN:1] tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else begin
      tail_q <= {tail_q[TAIL_LEN-1:1], rec_valid[LEVELS-2]};
    end
  end

  // memory levels, indexed 1 .. MEM_LEVELS
  entry_t [K-1:0] level_rec[1:MEM_LEVELS];

  for (genvar t = 1; t <= MEM_LEVELS; t++) begin : g_level
    localparam int unsigned DEPTH = level_depth(t);
    localparam int unsigned AW = $clog2(DEPTH);
    localparam int unsigned READ_TAP = FETCH_TAP + level_read_delay(t);
    localparam bit HOLD = (level_stage(t) % 2) == 1;

    logic                wr;
    logic                rd;
    logic                captured;
    logic   [    AW-1:0] wr_ptr_q;
    logic   [    AW-1:0] rd_ptr_q;
    entry_t [     K-1:0] wdata;
    logic   [LIST_W-1:0] rdata;
    logic   [LIST_W-1:0] capture_q;

    always_comb begin
      for (int i = 0; i < K; i++) begin
        wdata[i].symbol = rec[t-1][i].symbol;
        wdata[i].parent = PTR_W'(rec[t-1][i].parent);
      end
    end

    assign wr = rec_valid[t-1];
    assign rd = tail_q[READ_TAP];
    assign captured = tail_q[READ_TAP+1];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (wr) begin
          wr_ptr_q <= (wr_ptr_q == AW'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
        end
        if (rd) begin
          rd_ptr_q <= (rd_ptr_q == AW'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
        end
      end
    end

    bb_ram_1p #(
        .WIDTH(LIST_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (wr || rd),
        .we   (wr),
        .addr (wr ? wr_ptr_q : rd_ptr_q),
        .wdata(wdata),
        .rdata(rdata)
    );

    always_ff @(posedge clk) begin
      if (captured) begin
        capture_q <= rdata;
      end
    end

    if (HOLD) begin : g_hold
      logic [LIST_W-1:0] hold_q;

      always_ff @(posedge clk) begin
        if (tail_q[READ_TAP+2]) begin
          hold_q <= capture_q;
        end
      end

      assign level_rec[t] = hold_q;
    end else begin : g_direct
      assign level_rec[t] = capture_q;
    end

`ifndef SYNTHESIS
    // occupancy, for the pointer checks only
    int unsigned fill_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_q <= 0;
      end else begin
        fill_q <= fill_q + 32'(wr) - 32'(rd);
      end
    end

    a_write_phase :
    assert property (@(posedge clk) disable iff (!rst_n) wr |-> !phase)
    else $error("bb_survivor_mem: level %0d record strobe in a phase-high cycle", t);

    a_read_phase :
    assert property (@(posedge clk) disable iff (!rst_n) rd |-> phase && !wr)
    else $error("bb_survivor_mem: level %0d read collides with a write", t);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) wr |-> fill_q < DEPTH)
    else $error("bb_survivor_mem: level %0d overwrites an unread vector", t);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) rd |-> fill_q > 0)
    else $error("bb_survivor_mem: level %0d read with nothing stored", t);

    a_pointers :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(wr_ptr_q) == (32'(rd_ptr_q) + fill_q) % DEPTH)
    else $error("bb_survivor_mem: level %0d pointers disagree with the fill", t);
`endif
  end

  // traceback pipeline
  logic [TRACE_STAGES:0] stage_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[TRACE_STAGES-1:0], rec_valid[LEVELS-1]};
    end
  end

  // leaf capture
  logic      [K-1:0][PTR_W-1:0] leaf_parent_q;
  row_path_t [K-1:0]            leaf_trace_q;

  always_ff @(posedge clk) begin
    if (rec_valid[LEVELS-1]) begin
      for (int i = 0; i < K; i++) begin
        leaf_parent_q[i] <= PTR_W'(rec[LEVELS-1][i].parent);
        leaf_trace_q[i]  <= row_path_t'(rec[LEVELS-1][i].symbol);
      end
    end
  end

  // Stage j follows the pointers through levels MEM_LEVELS - 2j and the one
  // below it; stages past level 1 only carry the paths.
  for (genvar j = 0; j < TRACE_STAGES; j++) begin : g_trace
    localparam int UPPER = int'(MEM_LEVELS) - 2 * j;
    localparam int LOWER = UPPER - 1;
    localparam int UPPER_LEVEL = (UPPER >= 1) ? UPPER : 1;
    localparam int LOWER_LEVEL = (LOWER >= 1) ? LOWER : 1;

    logic      [K-1:0][PTR_W-1:0] parent_in;
    row_path_t [K-1:0]            trace_in;
    logic      [K-1:0][PTR_W-1:0] parent_d;
    row_path_t [K-1:0]            trace_d;
    /* verilator lint_off UNUSEDSIGNAL */  // the last stage's pointers have no reader
    logic      [K-1:0][PTR_W-1:0] parent_q;
    /* verilator lint_on UNUSEDSIGNAL */
    row_path_t [K-1:0]            trace_q;

    if (j == 0) begin : g_from_leaf
      assign parent_in = leaf_parent_q;
      assign trace_in  = leaf_trace_q;
    end else begin : g_from_stage
      assign parent_in = g_trace[j-1].parent_q;
      assign trace_in  = g_trace[j-1].trace_q;
    end

    always_comb begin
      parent_d = parent_in;
      trace_d  = trace_in;
      for (int i = 0; i < K; i++) begin
        if (UPPER >= 1) begin
          trace_d[i][LEVELS-UPPER_LEVEL] = level_rec[UPPER_LEVEL][parent_d[i]].symbol;
          parent_d[i] = PTR_W'(level_rec[UPPER_LEVEL][parent_d[i]].parent);
        end
        if (LOWER >= 1) begin
          trace_d[i][LEVELS-LOWER_LEVEL] = level_rec[LOWER_LEVEL][parent_d[i]].symbol;
          parent_d[i] = PTR_W'(level_rec[LOWER_LEVEL][parent_d[i]].parent);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid_q[j]) begin
        parent_q <= parent_d;
        trace_q  <= trace_d;
      end
    end
  end

  assign path_valid = stage_valid_q[TRACE_STAGES];
  assign path       = g_trace[TRACE_STAGES-1].trace_q;

`ifndef SYNTHESIS
  /* verilator lint_off TICKCOUNT */  // the delay is one level latency
  for (genvar t = 1; t < LEVELS; t++) begin : g_level_timing
    a_level_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rec_valid[t-1] |-> ##LEVEL_LAT rec_valid[t])
    else $error("bb_survivor_mem: level %0d strobe off the fixed latency", t + 1);
  end
  /* verilator lint_on TICKCOUNT */

  a_one_per_two :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid[0] |=> !rec_valid[0])
  else $error("bb_survivor_mem: records of two vectors in consecutive cycles");

  a_path_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_valid[LEVELS-1] |-> ##(TRACE_STAGES + 1) path_valid)
  else $error("bb_survivor_mem: paths off the fixed latency");
`endif

endmodule
