// Vectoring unit under proof, with every input free
module bb_cordic_vec_formal
  import bb_qr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [QR_STAGES-1:0] lead,
    input qr_word_t             x,
    input qr_word_t             y
);

  // the outputs are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  qr_dir_t                       dir0;
  logic     [QR_STAGES-1:1][1:0] dir_next;
  /* verilator lint_on UNUSEDSIGNAL */

  bb_cordic_vec u_vec (
      .clk     (clk),
      .rst_n   (rst_n),
      .lead    (lead),
      .x       (x),
      .y       (y),
      .dir0    (dir0),
      .dir_next(dir_next)
  );

  // Reset is held in the first cycle, so the trail check starts from a
  // known lead history. Later resets are free.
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
