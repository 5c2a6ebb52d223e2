// Word bound of the sorted working matrix
module bb_sort_range_props
  import bb_qr_pkg::*;
  import bb_cordic_range_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     valid,
    input qr_half_t sorted
);

  logic sorted_in;

  always_comb begin
    sorted_in = 1'b1;
    for (int row = 0; row < QR_ROWS; row++) begin
      for (int col = 0; col < QR_COLS; col++) begin
        sorted_in &= range_within(sorted[row][col].re, RANGE_SORTED)
                   && range_within(sorted[row][col].im, RANGE_SORTED);
      end
    end
  end

  a_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) !valid || sorted_in);

endmodule
