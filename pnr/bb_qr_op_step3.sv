// Givens step 3 of the QR, for layout: at column 0 the pair (0,4), at column 1 the phases of rows 2, 6, 10 and the pairs (1,3), (5,7), (9,11)
module bb_qr_op_step3
  import bb_qr_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     in_lead,
    input  logic     in_trail,
    input  qr_half_t in_data,
    input  qr_side_t in_side,
    output logic     out_lead,
    output logic     out_trail,
    output qr_half_t out_data,
    output qr_side_t out_side
);

  localparam int unsigned STEP = 3;

  bb_qr_op #(
      .PHASE  (OP_PHASE[STEP]),
      .COL    (OP_COL[STEP]),
      .LEAD   (OP_LEAD[STEP]),
      .PARTNER(OP_PARTNER[STEP])
  ) u_op (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_lead  (in_lead),
      .in_trail (in_trail),
      .in_data  (in_data),
      .in_side  (in_side),
      .out_lead (out_lead),
      .out_trail(out_trail),
      .out_data (out_data),
      .out_side (out_side)
  );

endmodule
