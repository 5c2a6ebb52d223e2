// One K-best level of the reduced configuration (K = 2), for layout
module bb_kbest_level_reduced
  import bb_pkg::*;
  import bb_kbest_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 phase,
    input  logic                                 in_valid,
    input  bb_surv_t      [BB_CFG_REDUCED.k-1:0] in_list,
    input  bb_kbest_ctx_t                        in_ctx,
    output logic                                 out_valid,
    output bb_surv_t      [BB_CFG_REDUCED.k-1:0] out_list,
    output bb_surv_rec_t  [BB_CFG_REDUCED.k-1:0] out_rec,
    output bb_kbest_ctx_t                        out_ctx
);

  bb_kbest_level #(
      .CFG(BB_CFG_REDUCED)
  ) u_level (
      .clk      (clk),
      .rst_n    (rst_n),
      .phase    (phase),
      .in_valid (in_valid),
      .in_list  (in_list),
      .in_ctx   (in_ctx),
      .out_valid(out_valid),
      .out_list (out_list),
      .out_rec  (out_rec),
      .out_ctx  (out_ctx)
  );

endmodule
