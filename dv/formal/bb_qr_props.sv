// Latency, tags and counts of the sorted QR's rows, bound into bb_qr
module bb_qr_props #(
    parameter int unsigned LATENCY = bb_qr_pkg::QR_LATENCY,
    parameter int unsigned ADDR_W  = bb_pkg::BB_SC_W,
    localparam int unsigned COUNT_W = $clog2(LATENCY + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   accept,
    input  logic                   in_bank,
    input  logic [     ADDR_W-1:0] in_addr,
    input  logic                   out_valid,
    input  logic                   out_bank,
    input  logic [     ADDR_W-1:0] out_addr,
    // rows of each bank inside the QR, for the checkers of the units around it
    output logic [1:0][COUNT_W-1:0] occupancy
);

  // accepted requests of the last LATENCY cycles, oldest at LATENCY-1
  logic [LATENCY-1:0]             flight_valid;
  logic [LATENCY-1:0]             flight_bank;
  logic [LATENCY-1:0][ADDR_W-1:0] flight_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      flight_valid <= {flight_valid[LATENCY-2:0], accept};
    end
  end

  always_ff @(posedge clk) begin
    flight_bank <= {flight_bank[LATENCY-2:0], in_bank};
    flight_addr <= {flight_addr[LATENCY-2:0], in_addr};
  end

  // each row leaves LATENCY cycles after its request, with its bank and address
  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == flight_valid[LATENCY-1]);

  a_out_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !out_valid || out_bank == flight_bank[LATENCY-1]);

  a_out_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !out_valid || out_addr == flight_addr[LATENCY-1]);

  // Rows taken and not yet out, by bank. The proof of the banks keeps only
  // a_out_counted and a_occupancy_bound, so it needs no delay line.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic taken;
    logic left;

    assign taken = accept && in_bank == 1'(b);
    assign left  = out_valid && out_bank == 1'(b);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occupancy[b] <= '0;
      end else begin
        occupancy[b] <= occupancy[b] + COUNT_W'(taken) - COUNT_W'(left);
      end
    end

    // Requests of this bank taken in the last i + 1 cycles. A count over the
    // whole delay line is hard for the solver to carry from one cycle to
    // the next, and these partial counts relate only neighbouring stages.
    logic [LATENCY-1:0][COUNT_W-1:0] window_q;
    logic [LATENCY-1:0]              window_ok;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_q <= '0;
      end else begin
        window_q[0] <= COUNT_W'(taken);
        for (int i = 1; i < LATENCY; i++) begin
          window_q[i] <= window_q[i-1] + COUNT_W'(taken);
        end
      end
    end

    always_comb begin
      window_ok[0] = window_q[0] == COUNT_W'(flight_valid[0] && flight_bank[0] == 1'(b));
      for (int i = 1; i < LATENCY; i++) begin
        window_ok[i] = window_q[i] == window_q[i-1] + COUNT_W'(flight_valid[i] && flight_bank[i] == 1'(b))
            && window_q[i] <= COUNT_W'(i + 1);
      end
    end

    a_window :
    assert property (@(posedge clk) disable iff (!rst_n) &window_ok);

    a_occupancy_count :
    assert property (@(posedge clk) disable iff (!rst_n) occupancy[b] == window_q[LATENCY-1]);

    // a row of a bank leaves only while one of that bank is inside, and the
    // QR never holds more rows than its latency
    a_out_counted :
    assert property (@(posedge clk) disable iff (!rst_n) !left || occupancy[b] != '0);

    a_occupancy_bound :
    assert property (@(posedge clk) disable iff (!rst_n) occupancy[b] <= COUNT_W'(LATENCY));
  end

endmodule
