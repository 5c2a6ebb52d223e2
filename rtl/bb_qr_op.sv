// One step of the Givens schedule: a phase step or a set of Givens pairs.
//
// A matrix arrives as two half-matrices on consecutive cycles, the H columns
// (lead) and then the Q^H columns (trail). Each vectoring unit works on the
// lead cycle only, and its rotation cells rotate both halves with the held
// directions. The cell at the vectored column computes the vectoring result
// itself, so on the lead cycle we only clear the entries the step zeroes.
// Rows outside the step pass through a delay line of the same length.
// Absent rows (at or above n_rx) must leave every cell unchanged. They
// always hold their initial values, so their outputs are replaced by those,
// and a present row paired with an absent one takes its input delayed.
module bb_qr_op
  import bb_qr_pkg::*;
#(
    parameter bit                                    PHASE   = 1'b1,
    parameter int unsigned                           COL     = 0,
    parameter logic        [QR_ROWS-1:0]             LEAD    = '1,
    parameter logic        [QR_ROWS-1:0][QR_IDX_W-1:0] PARTNER = '0
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     in_lead,
    input  logic     in_trail,
    input  qr_half_t in_data,
    input  qr_side_t in_side,
    output logic     out_lead,
    output logic     out_trail,
    output qr_half_t out_data,
    output qr_side_t out_side
);

  function automatic logic [QR_ROWS-1:0] active_rows();
    logic [QR_ROWS-1:0] rows;
    rows = LEAD;
    if (!PHASE) begin
      for (int row = 0; row < QR_ROWS; row++) begin
        if (LEAD[row]) rows[PARTNER[row]] = 1'b1;
      end
    end
    return rows;
  endfunction

  function automatic int unsigned lead_of(input logic [QR_IDX_W-1:0] partner);
    for (int row = 0; row < QR_ROWS; row++) begin
      if (LEAD[row] && PARTNER[row] == partner) return row;
    end
    return 0;
  endfunction

  localparam logic [QR_ROWS-1:0] ACTIVE = active_rows();

  logic    [  QR_OP_LAT:1] lead_q;
  logic    [  QR_OP_LAT:1] trail_q;
  logic    [QR_STAGES-1:0] stage_lead;
  logic    [QR_STAGES-1:0] stage_valid;
  logic                    clear;
  // Phase steps drive this with zeros and never read it.
  /* verilator lint_off UNUSEDSIGNAL */
  qr_row_t                 partner_row [QR_ROWS];
  /* verilator lint_on UNUSEDSIGNAL */

  // slot tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q  <= '0;
      trail_q <= '0;
    end else begin
      lead_q  <= {lead_q[QR_OP_LAT-1:1], in_lead};
      trail_q <= {trail_q[QR_OP_LAT-1:1], in_trail};
    end
  end

  assign stage_lead  = {lead_q[QR_STAGES-1:1], in_lead};
  assign stage_valid = stage_lead | {trail_q[QR_STAGES-1:1], in_trail};
  assign clear       = lead_q[QR_OP_LAT-1];
  assign out_lead    = lead_q[QR_OP_LAT];
  assign out_trail   = trail_q[QR_OP_LAT];

  // rows present and the initial rows, at the output
  // Only rows that can be absent read these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [QR_ROWS-1:0] out_present;
  qr_half_t               initial_rows;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_present  = qr_present_rows(out_side.n_rx);
  assign initial_rows = out_trail ? qr_identity(1'b1) : qr_identity(1'b0);

  for (genvar r = 0; r < QR_ROWS; r++) begin : g_row
    if (PHASE && LEAD[r]) begin : g_phase
      // rotate (Re, Im) of every entry of the row
      qr_dir_t                       dir0;
      logic     [QR_STAGES-1:1][1:0] dir_next;
      qr_pair_t                      result   [QR_HALF];
      qr_row_t                       row_out;

      bb_cordic_vec u_vec (
          .clk     (clk),
          .rst_n   (rst_n),
          .lead    (stage_lead),
          .x       (in_data[r][COL].re),
          .y       (in_data[r][COL].im),
          .dir0    (dir0),
          .dir_next(dir_next)
      );

      for (genvar c = 0; c < QR_HALF; c++) begin : g_col
        qr_pair_t pair;

        assign pair.u = in_data[r][c].re;
        assign pair.v = in_data[r][c].im;

        bb_cordic_rot u_rot (
            .clk     (clk),
            .rst_n   (rst_n),
            .lead    (stage_lead[QR_STAGES-2:0]),
            .valid   (stage_valid),
            .in_pair (pair),
            .dir0    (dir0),
            .dir_next(dir_next),
            .clear_u (1'b0),
            .clear_v ((c == COL) ? clear : 1'b0),
            .out_pair(result[c])
        );
      end

      always_comb begin
        for (int c = 0; c < QR_HALF; c++) begin
          row_out[c].re = result[c].u;
          row_out[c].im = result[c].v;
        end
      end

      if (r >= QR_MIN_RX) begin : g_absent
        assign out_data[r] = out_present[r] ? row_out : initial_rows[r];
      end else begin : g_present
        assign out_data[r] = row_out;
      end

      assign partner_row[r] = '0;

    end else if (!PHASE && LEAD[r]) begin : g_givens
      // rotate (row r, partner row) for the real and the imaginary parts
      localparam int unsigned Q = int'(PARTNER[r]);

      qr_dir_t                       dir0;
      logic     [QR_STAGES-1:1][1:0] dir_next;
      qr_pair_t                      re_result   [QR_HALF];
      qr_pair_t                      im_result   [QR_HALF];
      qr_row_t                       lead_out;
      qr_row_t                       partner_out;

      bb_cordic_vec u_vec (
          .clk     (clk),
          .rst_n   (rst_n),
          .lead    (stage_lead),
          .x       (in_data[r][COL].re),
          .y       (in_data[Q][COL].re),
          .dir0    (dir0),
          .dir_next(dir_next)
      );

      for (genvar c = 0; c < QR_HALF; c++) begin : g_col
        localparam bit VECTORED = (c == COL);

        qr_pair_t re_pair;
        qr_pair_t im_pair;

        assign re_pair.u = in_data[r][c].re;
        assign re_pair.v = in_data[Q][c].re;
        assign im_pair.u = in_data[r][c].im;
        assign im_pair.v = in_data[Q][c].im;

        bb_cordic_rot u_rot_re (
            .clk     (clk),
            .rst_n   (rst_n),
            .lead    (stage_lead[QR_STAGES-2:0]),
            .valid   (stage_valid),
            .in_pair (re_pair),
            .dir0    (dir0),
            .dir_next(dir_next),
            .clear_u (1'b0),
            .clear_v (VECTORED ? clear : 1'b0),
            .out_pair(re_result[c])
        );

        bb_cordic_rot u_rot_im (
            .clk     (clk),
            .rst_n   (rst_n),
            .lead    (stage_lead[QR_STAGES-2:0]),
            .valid   (stage_valid),
            .in_pair (im_pair),
            .dir0    (dir0),
            .dir_next(dir_next),
            .clear_u (VECTORED ? clear : 1'b0),
            .clear_v (VECTORED ? clear : 1'b0),
            .out_pair(im_result[c])
        );
      end

      always_comb begin
        for (int c = 0; c < QR_HALF; c++) begin
          lead_out[c].re    = re_result[c].u;
          lead_out[c].im    = im_result[c].u;
          partner_out[c].re = re_result[c].v;
          partner_out[c].im = im_result[c].v;
        end
      end

      // n_rx is QR_MIN_RX or QR_ROWS, so a lead row at or above QR_MIN_RX is
      // absent exactly when its partner is
      if (Q >= QR_MIN_RX && r < QR_MIN_RX) begin : g_half_present
        qr_row_t held;

        bb_qr_delay #(
            .WIDTH($bits(qr_row_t)),
            .DEPTH(QR_OP_LAT)
        ) u_held (
            .clk     (clk),
            .in_data (in_data[r]),
            .out_data(held)
        );

        assign out_data[r]    = out_present[Q] ? lead_out : held;
        assign partner_row[r] = out_present[Q] ? partner_out : initial_rows[Q];
      end else if (Q >= QR_MIN_RX) begin : g_absent
        assign out_data[r]    = out_present[Q] ? lead_out : initial_rows[r];
        assign partner_row[r] = out_present[Q] ? partner_out : initial_rows[Q];
      end else begin : g_present
        assign out_data[r]    = lead_out;
        assign partner_row[r] = partner_out;
      end

    end else if (!PHASE && ACTIVE[r]) begin : g_partner
      assign out_data[r]    = partner_row[lead_of(QR_IDX_W'(r))];
      assign partner_row[r] = '0;

    end else begin : g_idle
      bb_qr_delay #(
          .WIDTH($bits(qr_row_t)),
          .DEPTH(QR_OP_LAT)
      ) u_delay (
          .clk     (clk),
          .in_data (in_data[r]),
          .out_data(out_data[r])
      );

      assign partner_row[r] = '0;
    end
  end

  bb_qr_delay #(
      .WIDTH($bits(qr_side_t)),
      .DEPTH(QR_OP_LAT)
  ) u_side (
      .clk     (clk),
      .in_data (in_side),
      .out_data(out_side)
  );

`ifndef SYNTHESIS
  // a matrix is a lead cycle followed by its trail cycle
  a_lead_then_trail :
  assert property (@(posedge clk) disable iff (!rst_n) in_lead |=> in_trail && !in_lead);

  a_trail_after_lead :
  assert property (@(posedge clk) disable iff (!rst_n) in_trail |-> $past(in_lead));

  a_out_pairing :
  assert property (@(posedge clk) disable iff (!rst_n) out_lead |=> out_trail);

  // n_rx is one of the two antenna counts
  a_rx_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_lead || in_trail |-> int'(in_side.n_rx) == QR_MIN_RX || int'(in_side.n_rx) == QR_ROWS);
`endif

endmodule
