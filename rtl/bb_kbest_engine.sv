// K-best tree search of one lane: one level per real row in a chain, the
// first fed with the root survivor. Each level hands its list, records and
// the vector's row data to the next one level_latency cycles later.
module bb_kbest_engine
  import bb_pkg::*;
  import bb_kbest_pkg::*;
#(
    parameter bb_cfg_t CFG   = BB_CFG_PRODUCT,
    parameter type     req_t = bb_lane_req_t
) (
    input  logic                                     clk,
    /* verilator lint_off SYNCASYNCNET */  // the checks sample reset beside its asynchronous use
    input  logic                                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                     phase,
    input  logic                                     in_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the lane's own fields pass beside the engine
    input  req_t                                     in_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     out_valid,
    output bb_surv_t     [     CFG.k-1:0]            out_list,
    output logic         [CFG.levels-1:0]            rec_valid,
    output bb_surv_rec_t [CFG.levels-1:0][CFG.k-1:0] rec
);

  localparam int unsigned K = CFG.k;
  localparam int unsigned Levels = CFG.levels;

  // root list and row data
  bb_surv_t      [K-1:0] root;
  bb_kbest_ctx_t         root_ctx;

  always_comb begin
    root                   = '0;
    root[0].valid          = 1'b1;
    root[0].b              = in_req.ytil;

    root_ctx               = '0;
    root_ctx.row           = KB_ROW_W'(Levels - 1);
    root_ctx.norm_linf     = in_req.settings.norm_linf;
    root_ctx.apriori_scale = in_req.settings.apriori_scale;
    root_ctx.n_streams     = in_req.n_streams;
    root_ctx.zero_diag     = in_req.zero_diag;
    root_ctx.mods          = in_req.mods;
    root_ctx.r_diag        = in_req.r_diag;
    root_ctx.r_row         = in_req.r_diag[(Levels-1)/2];
    root_ctx.r_off         = in_req.r_off;
    root_ctx.level_prior   = in_req.level_prior;
  end

  // level chain
  logic          [Levels:0]        chain_valid;
  bb_surv_t      [Levels:0][K-1:0] chain_list;
  /* verilator lint_off UNUSEDSIGNAL */  // the leaf level's row data has no reader
  bb_kbest_ctx_t [Levels:0]        chain_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  assign chain_valid[0] = in_valid;
  assign chain_list[0]  = root;
  assign chain_ctx[0]   = root_ctx;

  // The product's levels go through a copy without parameters, because the
  // hierarchical build of Verilator accepts no parameters on a block.
  localparam bit ProductLevel = K == BB_CFG_PRODUCT.k
      && CFG.window == BB_CFG_PRODUCT.window
      && CFG.level_latency == BB_CFG_PRODUCT.level_latency;

  for (genvar t = 0; t < Levels; t++) begin : g_level
    if (ProductLevel) begin : g_product
      bb_kbest_level_product u_level (
          .clk      (clk),
          .rst_n    (rst_n),
          .phase    (phase),
          .in_valid (chain_valid[t]),
          .in_list  (chain_list[t]),
          .in_ctx   (chain_ctx[t]),
          .out_valid(chain_valid[t+1]),
          .out_list (chain_list[t+1]),
          .out_rec  (rec[t]),
          .out_ctx  (chain_ctx[t+1])
      );
    end else begin : g_sized
      bb_kbest_level #(
          .CFG(CFG)
      ) u_level (
          .clk      (clk),
          .rst_n    (rst_n),
          .phase    (phase),
          .in_valid (chain_valid[t]),
          .in_list  (chain_list[t]),
          .in_ctx   (chain_ctx[t]),
          .out_valid(chain_valid[t+1]),
          .out_list (chain_list[t+1]),
          .out_rec  (rec[t]),
          .out_ctx  (chain_ctx[t+1])
      );
    end
  end

  assign rec_valid = chain_valid[Levels:1];
  assign out_valid = chain_valid[Levels];
  assign out_list  = chain_list[Levels];

`ifndef SYNTHESIS
  localparam int unsigned EngineLatency = bb_engine_latency(CFG);

  // one vector per two cycles, fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !phase)
  else $error("vector offered in a phase-high cycle");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##EngineLatency out_valid)
  else $error("leaf list did not leave after %0d cycles", EngineLatency);

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> rec_valid[Levels-1])
  else $error("leaf list without its last record");

  // The levels take r_diag as unsigned, so its sign bit must stay clear.
  for (genvar k = 0; k < BB_STREAMS; k++) begin : g_diag
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !in_req.r_diag[k][BB_R_W-1])
    else $error("negative diagonal R of stream %0d", k);
  end

  // the leaf list is sorted and led by valid survivors
  for (genvar n = 0; n + 1 < K; n++) begin : g_leaf
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_list[n+1].valid |-> out_list[n].valid)
    else $error("leaf survivor %0d invalid ahead of a valid one", n);
  end
`endif

endmodule
