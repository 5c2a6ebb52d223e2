// Detection lane: K-best engine, survivor memory, LLR unit and context buffers
//
// A vector enters in a phase-low cycle and leaves exactly LANE_LAT cycles
// later. While the engine searches the tree, two one-port buffers keep what the
// LLR unit needs from the request: a narrow context read just before the leaf,
// and the a-priori beat with the metadata read just before the output. Both
// are written in phase-low cycles and read in phase-high ones.
module bb_lane
  import bb_pkg::*;
#(
    parameter bb_cfg_t CFG = BB_CFG_PRODUCT,
    parameter type req_t = bb_lane_req_t,
    parameter type rsp_t = bb_lane_rsp_t
) (
    input  logic clk,
    /* verilator lint_off SYNCASYNCNET */  // the assertions sample the reset too
    input  logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic phase,
    input  logic in_valid,
    input  req_t in_req,
    output logic out_valid,
    output rsp_t out_rsp
);

  localparam int unsigned ENGINE_LAT = bb_engine_latency(CFG);
  localparam int unsigned LANE_LAT = bb_lane_latency(CFG);

  // buffer reads, in cycles after the input; both must be phase-high cycles
  localparam int unsigned CTX_READ = ENGINE_LAT - 1;
  localparam int unsigned BEAT_READ = LANE_LAT - 3;
  localparam int unsigned CTX_DEPTH = (CTX_READ + 1) / 2;
  localparam int unsigned BEAT_DEPTH = (BEAT_READ + 1) / 2;
  localparam int unsigned CTX_AW = $clog2(CTX_DEPTH);
  localparam int unsigned BEAT_AW = $clog2(BEAT_DEPTH);

  if (CTX_READ % 2 != 1 || BEAT_READ % 2 != 1) begin : g_bad_phase
    $error("bb_lane: buffer reads fall into phase-low cycles");
  end

  typedef struct packed {
    logic [BB_STREAMS-1:0][1:0]          perm;
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;
    logic [BB_STREAMS-1:0]               zero_diag;
    logic [2:0]                          n_streams;
    bb_settings_t                        settings;
    logic                                blank;
  } ctx_t;

  typedef struct packed {
    logic [BB_LLR_BITS-1:0] prior;
    bb_meta_t               meta;
  } beat_t;

  // vectors in flight
  logic [LANE_LAT:1] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[LANE_LAT-1:1], in_valid};
    end
  end

  logic ctx_rd;
  logic beat_rd;

  assign ctx_rd  = flight_q[CTX_READ];
  assign beat_rd = flight_q[BEAT_READ];

  // buffer pointers
  logic [ CTX_AW-1:0] ctx_wr_ptr_q;
  logic [ CTX_AW-1:0] ctx_rd_ptr_q;
  logic [BEAT_AW-1:0] beat_wr_ptr_q;
  logic [BEAT_AW-1:0] beat_rd_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_wr_ptr_q  <= '0;
      ctx_rd_ptr_q  <= '0;
      beat_wr_ptr_q <= '0;
      beat_rd_ptr_q <= '0;
    end else begin
      if (in_valid) begin
        ctx_wr_ptr_q  <= (ctx_wr_ptr_q == CTX_AW'(CTX_DEPTH - 1)) ? '0 : ctx_wr_ptr_q + 1'b1;
        beat_wr_ptr_q <= (beat_wr_ptr_q == BEAT_AW'(BEAT_DEPTH - 1)) ? '0 : beat_wr_ptr_q + 1'b1;
      end
      if (ctx_rd) begin
        ctx_rd_ptr_q <= (ctx_rd_ptr_q == CTX_AW'(CTX_DEPTH - 1)) ? '0 : ctx_rd_ptr_q + 1'b1;
      end
      if (beat_rd) begin
        beat_rd_ptr_q <= (beat_rd_ptr_q == BEAT_AW'(BEAT_DEPTH - 1)) ? '0 : beat_rd_ptr_q + 1'b1;
      end
    end
  end

  // context buffer
  ctx_t ctx_wdata;
  ctx_t ctx_rdata;
  ctx_t ctx_q;

  assign ctx_wdata = '{
          perm: in_req.perm,
          mods: in_req.mods,
          zero_diag: in_req.zero_diag,
          n_streams: in_req.n_streams,
          settings: in_req.settings,
          blank: in_req.meta.flags.not_ready || in_req.meta.flags.index_err
      };

  bb_ram_1p #(
      .WIDTH($bits(ctx_t)),
      .DEPTH(CTX_DEPTH)
  ) u_ctx_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (in_valid || ctx_rd),
      .we   (in_valid),
      .addr (in_valid ? ctx_wr_ptr_q : ctx_rd_ptr_q),
      .wdata(ctx_wdata),
      .rdata(ctx_rdata)
  );

  always_ff @(posedge clk) begin
    if (flight_q[CTX_READ+1]) begin
      ctx_q <= ctx_rdata;
    end
  end

  // a-priori beat and metadata buffer
  beat_t beat_wdata;
  beat_t beat_rdata;
  beat_t beat_q;
  bb_meta_t meta_q;

  assign beat_wdata = '{prior: in_req.prior, meta: in_req.meta};

  bb_ram_1p #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (in_valid || beat_rd),
      .we   (in_valid),
      .addr (in_valid ? beat_wr_ptr_q : beat_rd_ptr_q),
      .wdata(beat_wdata),
      .rdata(beat_rdata)
  );

  always_ff @(posedge clk) begin
    if (flight_q[BEAT_READ+1]) begin
      beat_q <= beat_rdata;
    end
    if (flight_q[LANE_LAT-1]) begin
      meta_q <= beat_q.meta;
    end
  end

  // tree search
  logic                                     leaf_valid;
  bb_surv_t     [     CFG.k-1:0]            leaf;
  logic         [CFG.levels-1:0]            rec_valid;
  bb_surv_rec_t [CFG.levels-1:0][CFG.k-1:0] rec;

  bb_kbest_engine #(
      .CFG  (CFG),
      .req_t(req_t)
  ) u_engine (
      .clk      (clk),
      .rst_n    (rst_n),
      .phase    (phase),
      .in_valid (in_valid),
      .in_req   (in_req),
      .out_valid(leaf_valid),
      .out_list (leaf),
      .rec_valid(rec_valid),
      .rec      (rec)
  );

  // traceback
  logic                                            path_valid;
  logic [CFG.k-1:0][BB_ROWS-1:0][BB_PAM_IDX_W-1:0] path;

  bb_survivor_mem #(
      .CFG(CFG)
  ) u_survivors (
      .clk       (clk),
      .rst_n     (rst_n),
      .phase     (phase),
      .rec_valid (rec_valid),
      .rec       (rec),
      .path_valid(path_valid),
      .path      (path)
  );

  // LLRs
  logic                   llr_valid;
  logic [BB_LLR_BITS-1:0] llr;

  bb_llr_unit #(
      .CFG(CFG)
  ) u_llr (
      .clk       (clk),
      .rst_n     (rst_n),
      .leaf_valid(leaf_valid),
      .leaf      (leaf),
      .perm      (ctx_q.perm),
      .mods      (ctx_q.mods),
      .zero_diag (ctx_q.zero_diag),
      .n_streams (ctx_q.n_streams),
      .settings  (ctx_q.settings),
      .blank     (ctx_q.blank),
      .path_valid(path_valid),
      .path      (path),
      .prior     (beat_q.prior),
      .out_valid (llr_valid),
      .llr       (llr)
  );

  assign out_valid = flight_q[LANE_LAT];

  always_comb begin
    out_rsp      = '0;
    out_rsp.llr  = llr;
    out_rsp.meta = meta_q;
  end

`ifndef SYNTHESIS
  int unsigned ctx_fill_q;
  int unsigned beat_fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_fill_q  <= 0;
      beat_fill_q <= 0;
    end else begin
      ctx_fill_q  <= ctx_fill_q + 32'(in_valid) - 32'(ctx_rd);
      beat_fill_q <= beat_fill_q + 32'(in_valid) - 32'(beat_rd);
    end
  end

  a_input_phase :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !phase)
  else $error("bb_lane: vector offered in a phase-high cycle");

  // the phase of lane 1 stays high through reset
  a_phase_toggles :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && phase |=> !phase)
  else $error("bb_lane: phase did not toggle");

  a_one_per_two :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid)
  else $error("bb_lane: vectors in consecutive cycles");

  a_engine_latency :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_valid == flight_q[ENGINE_LAT])
  else $error("bb_lane: leaf list off the engine latency");

  a_llr_latency :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid == out_valid)
  else $error("bb_lane: LLRs off the lane latency");

  a_buffer_reads :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_rd || beat_rd) |-> phase)
  else $error("bb_lane: buffer read in a phase-low cycle");

  a_ctx_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_fill_q <= CTX_DEPTH && (!in_valid || ctx_fill_q < CTX_DEPTH)
      && (!ctx_rd || ctx_fill_q > 0)
      && 32'(ctx_wr_ptr_q) == (32'(ctx_rd_ptr_q) + ctx_fill_q) % CTX_DEPTH)
  else $error("bb_lane: context buffer pointers inconsistent, fill %0d", ctx_fill_q);

  a_beat_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fill_q <= BEAT_DEPTH && (!in_valid || beat_fill_q < BEAT_DEPTH)
      && (!beat_rd || beat_fill_q > 0)
      && 32'(beat_wr_ptr_q) == (32'(beat_rd_ptr_q) + beat_fill_q) % BEAT_DEPTH)
  else $error("bb_lane: beat buffer pointers inconsistent, fill %0d", beat_fill_q);
`endif

endmodule
