// Rotation of the received vector by Q^H
//
// Computes y~ = g * Q^H y per sorted stream from the channel-memory row, with
// rounding and saturation after the sum and after the scaling, and gathers the
// a-priori LLRs of each real tree row in sorted order. Each sorted stream has
// its own datapath of 32 products over the eight antennas
// (bb_rotation_stream), and the lane request travels beside them
// (bb_rotation_side). The request leaves on the lane chosen at ingest, eight
// cycles after it came in.
module bb_rotation #(
    parameter bb_pkg::bb_cfg_t CFG = bb_pkg::BB_CFG_PRODUCT,
    parameter type vec_t = bb_pkg::bb_vec_t,
    parameter type row_t = bb_pkg::bb_chan_row_t,
    parameter type req_t = bb_pkg::bb_lane_req_t
) (
    input logic clk,
    // the assertions use rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic in_valid,
    input vec_t in_vec,
    input row_t in_row,

    output logic [1:0] lane_valid,
    output req_t       lane_req
);

  import bb_pkg::*;

  localparam int unsigned STAGES = BB_ROT_LAT;
  localparam int unsigned ANT = CFG.antennas;

  // lane request beside the datapath
  logic [BB_G_W-1:0]     stream_g;
  logic [BB_G_EXP_W-1:0] stream_g_exp;
  logic [BB_STREAMS-1:0] stream_active;
  req_t                  side_req;

  bb_rotation_side #(
      .vec_t(vec_t),
      .row_t(row_t),
      .req_t(req_t)
  ) u_side (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_vec       (in_vec),
      .in_row       (in_row),
      .stream_g     (stream_g),
      .stream_g_exp (stream_g_exp),
      .stream_active(stream_active),
      .lane_valid   (lane_valid),
      .lane_req     (side_req)
  );

  // y~ of each sorted stream, row 2k+axis
  logic [BB_ROWS-1:0][BB_RES_W-1:0] ytil_q;

  for (genvar k = 0; k < BB_STREAMS; k++) begin : g_stream
    bb_rotation_stream #(
        .ANT(ANT)
    ) u_stream (
        .clk   (clk),
        .qh    (in_row.qh[k][ANT-1:0]),
        .y     (in_vec.y[ANT-1:0]),
        .g     (stream_g),
        .g_exp (stream_g_exp),
        .active(stream_active[k]),
        .ytil  (ytil_q[2*k+:2])
    );
  end

  // output
  always_comb begin
    lane_req = side_req;
    lane_req.ytil = ytil_q;
  end

`ifndef SYNTHESIS
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##(STAGES) lane_valid[$past(
      in_vec.lane, STAGES
  )]);

  a_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_valid));

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) |lane_valid |-> $past(in_valid, STAGES));
`endif

endmodule
