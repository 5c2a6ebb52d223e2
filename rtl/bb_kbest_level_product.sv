// The product's K-best level without parameters, a build unit of its own in Verilator
module bb_kbest_level_product
  import bb_pkg::*;
  import bb_kbest_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 phase,
    input  logic                                                 in_valid,
    input  logic [BB_CFG_PRODUCT.k*$bits(bb_surv_t)-1:0]         in_list,
    input  logic [$bits(bb_kbest_ctx_t)-1:0]                     in_ctx,
    output logic                                                 out_valid,
    output logic [BB_CFG_PRODUCT.k*$bits(bb_surv_t)-1:0]         out_list,
    output logic [BB_CFG_PRODUCT.k*$bits(bb_surv_rec_t)-1:0]     out_rec,
    output logic [$bits(bb_kbest_ctx_t)-1:0]                     out_ctx
);
  /*verilator hier_block*/

  bb_kbest_level #(
      .CFG(BB_CFG_PRODUCT)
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
