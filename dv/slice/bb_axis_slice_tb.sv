// Register slice testbench: order, occupancy, full rate and a registered TREADY
module bb_axis_slice_tb;

  typedef struct packed {
    logic [31:0] sequence_number;
    logic [63:0] data;
    logic        last;
  } beat_t;

  logic  clk = 1'b0;
  logic  rst_n;
  logic  in_valid;
  logic  in_ready;
  beat_t in_payload;
  logic  out_valid;
  logic  out_ready;
  beat_t out_payload;

  always #5 clk = ~clk;

  bb_axis_slice #(
      .payload_t(beat_t)
  ) u_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_payload (in_payload),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_payload(out_payload)
  );

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  // traffic settings
  int     valid_pct = 50;
  int     ready_pct = 50;
  bit     in_reset = 1'b1;

  // source and sink
  beat_t  sent              [$];
  int     next_sequence = 0;
  int     occupancy = 0;
  longint pushes = 0;
  longint pops = 0;
  bit     taken = 1'b0;

  function automatic beat_t new_beat();
    beat_t beat;
    beat.sequence_number = 32'(next_sequence);
    beat.data = {$urandom, $urandom};
    beat.last = 1'($urandom);
    next_sequence++;
    return beat;
  endfunction

  // drive on the falling edge; a source keeps its beat until it is taken
  always @(negedge clk) begin
    if (in_reset) begin
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      if (!in_valid || taken) begin
        if ($urandom_range(99) < valid_pct) begin
          in_valid   <= 1'b1;
          in_payload <= new_beat();
        end else begin
          in_valid <= 1'b0;
        end
      end
      out_ready <= $urandom_range(99) < ready_pct;
    end
  end

  // TREADY must not follow the inputs of its own cycle: toggle them after
  // the drive and look again before the next edge
  always @(negedge clk) begin
    logic  ready_seen;
    logic  valid_seen;
    beat_t payload_seen;
    logic  saved_valid;
    logic  saved_ready;
    #2;
    ready_seen   = in_ready;
    valid_seen   = out_valid;
    payload_seen = out_payload;
    saved_valid  = in_valid;
    saved_ready  = out_ready;
    in_valid     = !saved_valid;
    out_ready    = !saved_ready;
    #1;
    if (in_ready !== ready_seen) fail("TREADY follows same-cycle inputs");
    if (out_valid !== valid_seen || out_payload !== payload_seen)
      fail("output follows same-cycle inputs");
    in_valid  = saved_valid;
    out_ready = saved_ready;
  end

  // monitor on the rising edge
  always @(posedge clk) begin
    cycle++;
    taken = in_valid && in_ready;
    if (!rst_n) begin
      if (in_ready !== 1'b0 || out_valid !== 1'b0) fail("slice active in reset");
    end else begin
      if (in_ready !== (occupancy < 2))
        fail($sformatf("TREADY %b with %0d beats held", in_ready, occupancy));
      if (out_valid !== (occupancy > 0))
        fail($sformatf("out valid %b with %0d beats held", out_valid, occupancy));
      if (in_valid && in_ready) begin
        sent.push_back(in_payload);
        pushes++;
      end
      if (out_valid && out_ready) begin
        beat_t expected;
        pops++;
        if (sent.size() == 0) begin
          fail("beat out of an empty slice");
        end else begin
          expected = sent.pop_front();
          if (out_payload !== expected)
            fail($sformatf(
                 "beat %0d out, expected %0d (data %h, expected %h)",
                 out_payload.sequence_number,
                 expected.sequence_number,
                 out_payload.data,
                 expected.data
                 ));
        end
      end
      occupancy = occupancy + int'(in_valid && in_ready) - int'(out_valid && out_ready);
    end
  end

  task automatic run_traffic(int cycles, int valid, int ready);
    valid_pct = valid;
    ready_pct = ready;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    valid_pct = 0;
    ready_pct = 100;
    repeat (5) @(posedge clk);
    if (sent.size() != 0) fail($sformatf("%0d beats never came out", sent.size()));
  endtask

  task automatic do_reset();
    @(negedge clk);
    in_reset = 1'b1;
    rst_n = 1'b0;
    sent.delete();
    occupancy = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // the first cycle after reset already accepts
    #1;
    if (in_ready !== 1'b1) fail("TREADY low in the first cycle after reset");
    in_reset = 1'b0;
  endtask

  initial begin
    longint start_pops;
    longint start_pushes;
    int     not_ready_cycles;

    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_payload = '0;
    do_reset();

    $display("random valid and ready");
    run_traffic(3000, 50, 50);
    run_traffic(3000, 90, 30);
    run_traffic(3000, 30, 90);
    drain();

    $display("sink always ready, source always valid: one beat per clock");
    valid_pct = 100;
    ready_pct = 100;
    repeat (4) @(posedge clk);
    #1;
    start_pops = pops;
    start_pushes = pushes;
    not_ready_cycles = 0;
    repeat (500) begin
      @(posedge clk);
      #1;
      if (!in_ready) not_ready_cycles++;
    end
    if (pops - start_pops != 500 || pushes - start_pushes != 500)
      fail($sformatf(
           "%0d beats in and %0d out in 500 cycles", pushes - start_pushes, pops - start_pops));
    if (not_ready_cycles != 0) fail($sformatf("TREADY low for %0d cycles", not_ready_cycles));
    drain();

    $display("sink stalled: the slice fills to two and holds");
    valid_pct = 100;
    ready_pct = 0;
    repeat (20) @(posedge clk);
    if (occupancy != 2 || in_ready) fail($sformatf("stalled slice holds %0d beats", occupancy));
    run_traffic(2000, 70, 70);
    drain();

    $display("reset with beats held");
    valid_pct = 100;
    ready_pct = 0;
    repeat (10) @(posedge clk);
    do_reset();
    run_traffic(2000, 60, 60);
    drain();

    if (pops < 5000) fail($sformatf("only %0d beats passed", pops));
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: %0d beats in order", pops);
    $finish;
  end

endmodule
