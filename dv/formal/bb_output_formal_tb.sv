// Random legal traffic through the output proof harness
module bb_output_formal_tb;

  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned SEQ_W = 12;
  localparam int unsigned PHASES = 40;
  localparam int unsigned PHASE_CYCLES = 100;
  localparam int unsigned DRAIN_CYCLES = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic lane0_valid = 1'b0;
  logic lane0_last = 1'b0;
  logic lane1_valid = 1'b0;
  logic lane1_last = 1'b0;
  logic tready = 1'b0;

  always #1 clk = !clk;

  bb_output_formal #(
      .SKID_DEPTH(SKID_DEPTH),
      .SEQ_W     (SEQ_W)
  ) u_harness (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane0_valid      (lane0_valid),
      .lane0_last       (lane0_last),
      .lane1_valid      (lane1_valid),
      .lane1_last       (lane1_last),
      .m_axis_llr_tready(tready)
  );

  // one beat on a random lane, or none
  task automatic drive(input int unsigned rate, input int unsigned last_rate,
                       input int unsigned ready_rate);
    logic beat;
    logic lane;
    logic last;
    beat = ($urandom_range(99) < rate);
    lane = 1'($urandom_range(1));
    last = ($urandom_range(99) < last_rate);
    lane0_valid <= beat && !lane;
    lane1_valid <= beat && lane;
    lane0_last  <= last;
    lane1_last  <= last;
    tready      <= ($urandom_range(99) < ready_rate);
  endtask

  int unsigned markers;
  int unsigned data_beats;

  always @(posedge clk) begin
    if (rst_n && tready && u_harness.m_axis_llr_tvalid) begin
      if (u_harness.out_is_marker) begin
        markers++;
      end else begin
        data_beats++;
      end
    end
  end

  // The reset edge at time zero clears the unit before the first clock edge.
  initial begin
    int unsigned rate;
    int unsigned last_rate;
    int unsigned ready_rate;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // phases of random load, symbol length and back-pressure
    for (int phase = 0; phase < PHASES; phase++) begin
      rate       = $urandom_range(100, 20);
      last_rate  = $urandom_range(60, 10);
      ready_rate = $urandom_range(100, 10);
      repeat (PHASE_CYCLES) begin
        @(posedge clk);
        drive(rate, last_rate, ready_rate);
      end
    end

    // close the open symbol, then drain with TREADY high
    @(posedge clk);
    drive(100, 100, 100);
    @(posedge clk);
    lane0_valid <= 1'b0;
    lane1_valid <= 1'b0;
    tready      <= 1'b1;
    repeat (DRAIN_CYCLES) @(posedge clk);

    if (u_harness.accounted != u_harness.accepted || u_harness.m_axis_llr_tvalid) begin
      $fatal(1, "drain: %0d of %0d beats accounted for", u_harness.accounted, u_harness.accepted);
    end
    if (markers == 0 || data_beats == 0) begin
      $fatal(1, "traffic too thin: %0d data beats, %0d markers", data_beats, markers);
    end
    $display("PASS: %0d data beats, %0d markers", data_beats, markers);
    $finish;
  end

endmodule
