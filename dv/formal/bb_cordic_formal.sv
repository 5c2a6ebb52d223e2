// Rotation cell under proof, with every input free
module bb_cordic_formal
  import bb_qr_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic     [QR_STAGES-2:0]        lead,
    input logic     [QR_STAGES-1:0]        valid,
    input qr_pair_t                        in_pair,
    input qr_dir_t                         dir0,
    input logic     [QR_STAGES-1:1][1:0]   dir_next,
    input logic                            clear_u,
    input logic                            clear_v
);

  // the output is read by nothing, the stages by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  qr_pair_t out_pair;
  /* verilator lint_on UNUSEDSIGNAL */

  bb_cordic_rot u_rot (
      .clk     (clk),
      .rst_n   (rst_n),
      .lead    (lead),
      .valid   (valid),
      .in_pair (in_pair),
      .dir0    (dir0),
      .dir_next(dir_next),
      .clear_u (clear_u),
      .clear_v (clear_v),
      .out_pair(out_pair)
  );

endmodule
