// Survivor memory of one lane in the reduced configuration (K = 2), for layout
module bb_survivor_mem_reduced
  import bb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic phase,
    input logic [BB_CFG_REDUCED.levels-1:0] rec_valid,
    input bb_surv_rec_t [BB_CFG_REDUCED.levels-1:0][BB_CFG_REDUCED.k-1:0] rec,
    output logic path_valid,
    output logic [BB_CFG_REDUCED.k-1:0][BB_ROWS-1:0][BB_PAM_IDX_W-1:0] path
);

  bb_survivor_mem #(
      .CFG(BB_CFG_REDUCED)
  ) u_mem (
      .clk       (clk),
      .rst_n     (rst_n),
      .phase     (phase),
      .rec_valid (rec_valid),
      .rec       (rec),
      .path_valid(path_valid),
      .path      (path)
  );

endmodule
