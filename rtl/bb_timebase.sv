// 64-bit time base
module bb_timebase
  import bb_pkg::*;
(
    input  logic                 clk,
    // the assertions use rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 load,
    input  logic [BB_TIME_W-1:0] load_value,
    output logic [BB_TIME_W-1:0] time_base
);

  logic [BB_TIME_W-1:0] count;

  // The register block raises load in the cycle after the APB write, and the
  // staged value must show in that same cycle, so the load bypasses the
  // counter and the counter continues from the loaded value.
  assign time_base = load ? load_value : count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= time_base + BB_TIME_W'(1);
    end
  end

`ifndef SYNTHESIS
  a_zero_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !$past(rst_n) |-> time_base == '0);

  a_increment :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> count == $past(time_base) + 1'b1);
`endif

endmodule
