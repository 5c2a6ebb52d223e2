// Lane smoke test with the K-best engine: one QPSK stream, noise-free vector, LLRs from the metric rules
module bb_lane_smoke_tb;
  import bb_pkg::*;

  localparam int R_DIAG = 256;  // 1.0 with 8 fraction bits
  localparam int SHIFT = 2;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         phase = 1'b0;
  logic         in_valid = 1'b0;
  bb_lane_req_t in_req = '0;
  logic         out_valid;
  bb_lane_rsp_t out_rsp;
  longint       cycle = 0;
  longint       sent_cycle      [$];
  int unsigned  checked = 0;
  int unsigned  failures = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    phase <= !phase;
  end

  bb_lane #(
      .CFG  (BB_CFG_PRODUCT),
      .req_t(bb_lane_req_t),
      .rsp_t(bb_lane_rsp_t)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .phase    (phase),
      .in_valid (in_valid),
      .in_req   (in_req),
      .out_valid(out_valid),
      .out_rsp  (out_rsp)
  );

  // Symbol (+1, -1) sent through r = 1.0, so p = (1, 0) and the labels are b0 = 1, b1 = 0.
  // The nearest other point on each axis lies 2r away: dc = (2r)^2 >> 12.
  function automatic logic [BB_LLR_BITS-1:0] expected_llr();
    int dc;
    int mag;
    logic [BB_LLR_BITS-1:0] llr;
    dc  = ((2 * R_DIAG) * (2 * R_DIAG)) >>> 12;
    mag = dc >>> SHIFT;
    if (mag > 127) mag = 127;
    if (mag < 1) mag = 1;
    llr = '0;
    llr[7:0] = 8'(-mag);
    llr[15:8] = 8'(mag);
    return llr;
  endfunction

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      longint start;
      start = sent_cycle.pop_front();
      checked++;
      if (cycle - start != BB_LANE_LAT) begin
        $error("latency %0d, expected %0d", cycle - start, BB_LANE_LAT);
        failures++;
      end
      if (out_rsp.llr !== expected_llr()) begin
        $error("LLRs %h, expected %h", out_rsp.llr[15:0], expected_llr() & 16'hffff);
        failures++;
      end
      if (out_rsp.meta !== in_req.meta) begin
        $error("meta %h, sent %h", out_rsp.meta, in_req.meta);
        failures++;
      end
      $display("smoke: slot 0 %0d, slot 1 %0d at latency %0d", $signed(out_rsp.llr[7:0]),
               $signed(out_rsp.llr[15:8]), cycle - start);
    end
  end

  initial begin
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    while (!phase) @(posedge clk);

    in_req.ytil[0]         <= 18'(R_DIAG);
    in_req.ytil[1]         <= 18'(-R_DIAG);
    in_req.r_diag[0]       <= 16'(R_DIAG);
    in_req.mods            <= '0;
    in_req.perm            <= {2'd3, 2'd2, 2'd1, 2'd0};
    in_req.n_streams       <= 3'd1;
    in_req.settings        <= BB_SETTINGS_RESET;
    in_req.meta.pkt_id     <= 8'h5a;
    in_req.meta.symbol     <= 12'd7;
    in_req.meta.subcarrier <= 12'd42;
    in_valid               <= 1'b1;
    sent_cycle.push_back(cycle + 1);
    @(posedge clk);
    in_valid <= 1'b0;

    repeat (BB_LANE_LAT + 10) @(posedge clk);
    if (checked != 1 || failures != 0) begin
      $fatal(1, "lane smoke: %0d outputs, %0d failures", checked, failures);
    end
    $display("lane smoke: pass");
    $finish;
  end

endmodule
