// Givens step 1 of the QR, for layout: at column 0 the pairs (0,1), (2,3), (4,5), (6,7), (8,9), (10,11)
module bb_qr_op_step1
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

  localparam int unsigned STEP = 1;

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
