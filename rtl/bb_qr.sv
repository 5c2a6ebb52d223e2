// Sorted CORDIC Givens QR, zero-forcing or MMSE-regularized, one matrix every
// second cycle.
//
// The front end scales the columns, computes exact keys and sorts the present
// columns. The working matrix has a row per antenna and, in MMSE mode, a D
// row per stream below them. It passes the QR_STEPS steps of the overlapped
// Givens schedule as two half-matrices on consecutive cycles, so every
// rotation cell serves both halves. Each step is a fixed number of stages
// in both modes, so a matrix always takes QR_LATENCY cycles.
module bb_qr
  import bb_pkg::*;
  import bb_qr_pkg::*;
#(
    parameter bb_cfg_t CFG   = BB_CFG_PRODUCT,
    parameter type     req_t = bb_qr_req_t,
    parameter type     rsp_t = bb_qr_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  req_t in_req,
    output logic out_valid,
    output rsp_t out_rsp
);

  if (CFG.antennas != BB_ANTENNAS) begin : g_cfg_check
    $error("bb_qr supports %0d receive antennas only", BB_ANTENNAS);
  end

  if (QR_LATENCY > BB_QR_MAX_LAT) begin : g_latency_check
    $error("bb_qr latency %0d exceeds %0d", QR_LATENCY, BB_QR_MAX_LAT);
  end

  if (!qr_schedule_ok()) begin : g_schedule_check
    $error("bb_qr Givens schedule has the wrong shape (%0d steps)", QR_STEPS);
  end

  // the vectored column must travel on the lead cycle
  if (QR_COLS > QR_HALF) begin : g_half_check
    $error("bb_qr needs the H columns in the lead half");
  end

  // input handshake: ready drops for the cycle after every accept
  logic ready_q;
  logic accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= !(in_valid && ready_q);
    end
  end

  assign in_ready = ready_q;
  assign accept   = in_valid && ready_q;

  // scaling, norms and order
  qr_meta_t                in_meta;
  logic                    scale_valid;
  qr_a_mat_t               scale_a;
  qr_norm_t  [QR_COLS-1:0] scale_norm;
  logic      [QR_COLS-1:0] scale_zero;
  qr_meta_t                scale_meta;

  assign in_meta.mmse      = in_req.qr_mmse;
  assign in_meta.mods      = in_req.mods;
  assign in_meta.n_rx      = in_req.n_rx;
  assign in_meta.n_streams = in_req.n_streams;
  assign in_meta.bank      = in_req.bank;
  assign in_meta.addr      = in_req.addr;

  bb_qr_scale u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_h     (in_req.h),
      .in_g     (in_req.g),
      .in_g_exp (in_req.g_exp),
      .in_meta  (in_meta),
      .out_valid(scale_valid),
      .out_a    (scale_a),
      .out_norm (scale_norm),
      .out_zero (scale_zero),
      .out_meta (scale_meta)
  );

  logic     [QR_STEPS:0] step_lead;
  logic     [QR_STEPS:0] step_trail;
  qr_half_t              step_data  [QR_STEPS+1];
  qr_side_t              step_side  [QR_STEPS+1];

  bb_qr_sort u_sort (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scale_valid),
      .in_a     (scale_a),
      .in_norm  (scale_norm),
      .in_zero  (scale_zero),
      .in_meta  (scale_meta),
      .out_lead (step_lead[0]),
      .out_trail(step_trail[0]),
      .out_data (step_data[0]),
      .out_side (step_side[0])
  );

  // Givens schedule
  for (genvar n = 0; n < QR_STEPS; n++) begin : g_step
    bb_qr_op #(
        .PHASE  (OP_PHASE[n]),
        .LEAD   (OP_LEAD[n]),
        .COL    (OP_COL[n]),
        .PARTNER(OP_PARTNER[n])
    ) u_op (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_lead  (step_lead[n]),
        .in_trail (step_trail[n]),
        .in_data  (step_data[n]),
        .in_side  (step_side[n]),
        .out_lead (step_lead[n+1]),
        .out_trail(step_trail[n+1]),
        .out_data (step_data[n+1]),
        .out_side (step_side[n+1])
    );
  end

  // output row
  bb_chan_row_t               row;
  logic                       row_bank;
  logic         [BB_SC_W-1:0] row_addr;

  bb_qr_row u_row (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_lead  (step_lead[QR_STEPS]),
      .in_trail (step_trail[QR_STEPS]),
      .in_data  (step_data[QR_STEPS]),
      .in_side  (step_side[QR_STEPS]),
      .out_valid(out_valid),
      .out_row  (row),
      .out_bank (row_bank),
      .out_addr (row_addr)
  );

  always_comb begin
    out_rsp      = '0;
    out_rsp.row  = row;
    out_rsp.bank = row_bank;
    out_rsp.addr = row_addr;
  end

`ifndef SYNTHESIS
  // handshake
  a_ready_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> !in_ready);

  // ready is low through reset and rises in the second cycle after it
  a_ready_every_other :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !in_ready |=> in_ready);

  // the source holds its offer until it is taken
  req_t held_req;

  always_ff @(posedge clk) begin
    held_req <= in_req;
  end

  a_source_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && in_req == held_req);

  // fixed latency: out_valid is the accept of QR_LATENCY cycles before
  logic [QR_LATENCY-1:0] accept_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_history <= '0;
    end else begin
      accept_history <= {accept_history[QR_LATENCY-2:0], accept};
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == accept_history[QR_LATENCY-1]);

  // row contents
  for (genvar k = 0; k < BB_STREAMS; k++) begin : g_row_assert
    a_diag_nonnegative :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> !out_rsp.row.r_diag[k][BB_R_W-1]);
  end
`endif

endmodule
