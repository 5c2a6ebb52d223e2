// Fixed delay line for data that passes an operation untouched
module bb_qr_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  logic [WIDTH-1:0] line_q[DEPTH];

  always_ff @(posedge clk) begin
    line_q[0] <= in_data;
    for (int i = 1; i < DEPTH; i++) begin
      line_q[i] <= line_q[i-1];
    end
  end

  assign out_data = line_q[DEPTH-1];

endmodule
