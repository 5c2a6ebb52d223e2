// One step of the Givens schedule: phase vectorings and Givens pairs.
//
// Each operation of the step has its own vectoring unit at its own column,
// and its rotation cells rotate both half-matrices (lead, then trail) with the
// directions of the lead cycle. Rows outside the step pass through a delay
// line of the same length. Absent rows hold zeros, which a phase vectoring
// leaves as they are. A pair whose second row is absent gives zero for that
// row and the first row's input, delayed.
module bb_qr_op
  import bb_qr_pkg::*;
#(
    parameter logic [QR_ROWS-1:0]               PHASE   = '1,
    parameter logic [QR_ROWS-1:0]               LEAD    = '0,
    parameter logic [QR_ROWS-1:0][QR_COL_W-1:0] COL     = '0,
    parameter logic [QR_ROWS-1:0][QR_IDX_W-1:0] PARTNER = '0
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

  localparam logic [QR_ROWS-1:0] SECOND = qr_second_rows(LEAD, PARTNER);

  if ((PHASE & LEAD) != '0 || ((PHASE | LEAD) & SECOND) != '0) begin : g_shape_check
    $error("bb_qr_op: a row takes part in two operations");
  end

  logic    [  QR_OP_LAT:1] lead_q;
  logic    [  QR_OP_LAT:1] trail_q;
  logic    [QR_STAGES-1:0] stage_lead;
  logic    [QR_STAGES-1:0] stage_valid;
  logic                    clear;
  // Only the first rows of pairs drive this.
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

  // rows present, at the output
  // Only the pairs whose second row can be absent read this.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QR_ROWS-1:0] out_present;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_present = out_side.rows;

  for (genvar r = 0; r < QR_ROWS; r++) begin : g_row
    if (PHASE[r]) begin : g_phase
      // rotate (Re, Im) of every entry of the row
      localparam int unsigned K = int'(COL[r]);

      qr_dir_t                       dir0;
      logic     [QR_STAGES-1:1][1:0] dir_next;
      qr_pair_t                      result   [QR_HALF];
      qr_row_t                       row_out;

      bb_cordic_vec u_vec (
          .clk     (clk),
          .rst_n   (rst_n),
          .lead    (stage_lead),
          .x       (in_data[r][K].re),
          .y       (in_data[r][K].im),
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
            .clear_v ((c == K) ? clear : 1'b0),
            .out_pair(result[c])
        );
      end

      always_comb begin
        for (int c = 0; c < QR_HALF; c++) begin
          row_out[c].re = result[c].u;
          row_out[c].im = result[c].v;
        end
      end

      // An absent row is zero, and the vectoring and rotations of zeros give
      // zeros, so it needs no select here.
      assign out_data[r]    = row_out;
      assign partner_row[r] = '0;

    end else if (LEAD[r]) begin : g_givens
      // rotate (row r, partner row) for the real and the imaginary parts
      localparam int unsigned K = int'(COL[r]);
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
          .x       (in_data[r][K].re),
          .y       (in_data[Q][K].re),
          .dir0    (dir0),
          .dir_next(dir_next)
      );

      for (genvar c = 0; c < QR_HALF; c++) begin : g_col
        localparam bit VECTORED = (c == K);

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

      // The first row is the lower one, so it is absent only with its
      // second row, and then the delay line holds its zeros.
      if (Q >= QR_MIN_RX) begin : g_absent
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
        assign partner_row[r] = out_present[Q] ? partner_out : '0;
      end else begin : g_present
        assign out_data[r]    = lead_out;
        assign partner_row[r] = partner_out;
      end

    end else if (SECOND[r]) begin : g_partner
      localparam int unsigned FIRST = qr_first_row(LEAD, PARTNER, r);

      assign out_data[r]    = partner_row[FIRST];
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

  // the present rows are rows 0 to P - 1, with P at least QR_MIN_RX
  logic [QR_ROWS-1:0] in_rows;

  assign in_rows = in_side.rows;

  a_rows_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_lead || in_trail |-> ((in_rows + 1'b1) & in_rows) == '0 && &in_rows[QR_MIN_RX-1:0]);

  for (genvar r = 0; r < QR_ROWS; r++) begin : g_assert
    // absent rows hold zeros
    a_absent_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      (in_lead || in_trail) && !in_rows[r] |-> in_data[r] == '0);

    a_absent_out_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      (out_lead || out_trail) && !out_present[r] |-> out_data[r] == '0);

    // a row's entries left of its column are zero, and a pair's are real at it
    if (PHASE[r] || LEAD[r]) begin : g_left
      localparam int unsigned K = int'(COL[r]);

      logic left_zero;

      always_comb begin
        left_zero = 1'b1;
        for (int c = 0; c < QR_COLS; c++) begin
          left_zero &= c >= int'(K) || in_data[r][c] == '0;
        end
      end

      a_left_zero :
      assert property (@(posedge clk) disable iff (!rst_n) in_lead |-> left_zero);
    end

    if (LEAD[r]) begin : g_real
      localparam int unsigned K = int'(COL[r]);
      localparam int unsigned Q = int'(PARTNER[r]);

      a_pair_real :
      assert property (@(posedge clk) disable iff (!rst_n)
        in_lead |-> in_data[r][K].im == '0 && in_data[Q][K].im == '0);
    end
  end
`endif

endmodule
