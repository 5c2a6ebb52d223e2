// AXI4-Stream register slice
//
// Two entries at full rate: a head register that drives the sink and a skid
// register that catches the beat accepted in the cycle the sink stalls. The
// ready seen by the source is the inverted skid-full flop, gated by the
// synchronized reset, so no path runs from either side's inputs to it.
module bb_axis_slice #(
    parameter type payload_t = logic
) (
    input logic clk,
    // the assertions use rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // source side
    input  logic     in_valid,
    output logic     in_ready,
    input  payload_t in_payload,

    // sink side
    output logic     out_valid,
    input  logic     out_ready,
    output payload_t out_payload
);

  logic     head_valid_q;
  logic     skid_valid_q;
  payload_t head_q;
  payload_t skid_q;

  logic     push;
  logic     pop;
  logic     head_load;

  assign in_ready  = rst_n && !skid_valid_q;
  assign push      = in_valid && in_ready;
  assign pop       = head_valid_q && out_ready;
  assign head_load = pop || !head_valid_q;

  // occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  // payload, data only
  // The skid register takes the input whenever it is empty, so its enable
  // does not wait for the sink's ready, which arrives late.
  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= skid_valid_q ? skid_q : in_payload;
    end
    if (!skid_valid_q) begin
      skid_q <= in_payload;
    end
  end

  assign out_valid   = head_valid_q;
  assign out_payload = head_q;

`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready);

  // The head flop is cleared by the first edge in reset, because a reset that
  // is already low when the simulation starts gives no falling edge.
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> rst_n || !out_valid);

  a_skid_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> head_valid_q);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> !push);

  a_source_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_payload
  ));

  a_sink_sees_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_payload
  ));

  a_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n) out_ready |=> in_ready);
`endif

endmodule
