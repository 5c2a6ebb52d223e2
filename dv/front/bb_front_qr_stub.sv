// Behavioral stand-in for the sorted QR: one matrix per two cycles, fixed latency
module bb_front_qr_stub #(
    parameter int unsigned LATENCY = 40
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  bb_pkg::bb_qr_req_t in_req,
    output logic               out_valid,
    output bb_pkg::bb_qr_rsp_t out_rsp
);

  import bb_pkg::*;

  bb_qr_rsp_t pipe_rsp  [LATENCY];
  logic       pipe_valid[LATENCY];
  logic       busy_q;

  assign in_ready = rst_n && !busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      for (int s = 0; s < LATENCY; s++) pipe_valid[s] <= 1'b0;
    end else begin
      busy_q <= in_valid && in_ready;
      pipe_valid[0] <= in_valid && in_ready;
      pipe_rsp[0].row <= bb_front_tb_pkg::stub_row(in_req);
      pipe_rsp[0].bank <= in_req.bank;
      pipe_rsp[0].addr <= in_req.addr;
      for (int s = 1; s < LATENCY; s++) begin
        pipe_valid[s] <= pipe_valid[s-1];
        pipe_rsp[s]   <= pipe_rsp[s-1];
      end
    end
  end

  assign out_valid = pipe_valid[LATENCY-1];
  assign out_rsp   = pipe_rsp[LATENCY-1];

endmodule
