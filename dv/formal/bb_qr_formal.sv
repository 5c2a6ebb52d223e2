// Sorted QR under proof, with every input free
module bb_qr_formal
  import bb_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input bb_qr_req_t in_req
);

  // outputs are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic       in_ready;
  logic       out_valid;
  bb_qr_rsp_t out_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  bb_qr u_qr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_req   (in_req),
      .out_valid(out_valid),
      .out_rsp  (out_rsp)
  );

  // Reset is held in the first cycle. Later resets are free, so every
  // property must also hold from a reset in mid-run.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

endmodule
