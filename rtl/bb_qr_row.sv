// Channel-memory row assembly.
//
// R and the first Q^H columns leave the last step on the lead cycle and the
// other Q^H columns on the trail cycle. We load each field of the output
// register from the half that holds it, and raise the valid with the second
// load. Entries of sorted positions at or above n_streams are zero. In MMSE
// mode a stream whose norm is zero gets a zero diagonal instead of the
// array's d, so that zero_diag marks it as in zero-forcing mode.
module bb_qr_row
  import bb_pkg::*;
  import bb_qr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_lead,
    input  logic                       in_trail,
    /* verilator lint_off UNUSEDSIGNAL */  // rows below the streams and the present rows
    input  qr_half_t                   in_data,
    input  qr_side_t                   in_side,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       out_valid,
    output bb_chan_row_t               out_row,
    output logic                       out_bank,
    output logic         [BB_SC_W-1:0] out_addr
);

  localparam int unsigned OFF_J[BB_OFFDIAG] = '{0, 0, 0, 1, 1, 2};
  localparam int unsigned OFF_K[BB_OFFDIAG] = '{1, 2, 3, 2, 3, 3};

  logic                       valid_q;
  bb_chan_row_t               row_q;
  logic                       bank_q;
  logic         [BB_SC_W-1:0] addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_trail;
    end
  end

  // positions below n_streams
  logic [BB_STREAMS-1:0] present;

  always_comb begin
    for (int k = 0; k < BB_STREAMS; k++) begin
      present[k] = 3'(k) < in_side.n_streams;
    end
  end

  // R from the lead half
  logic [BB_STREAMS-1:0][  BB_R_W-1:0] r_diag;
  logic [BB_OFFDIAG-1:0][2*BB_R_W-1:0] r_off;
  logic [BB_STREAMS-1:0]               zero_diag;

  logic [BB_STREAMS-1:0]               diag_kept;

  always_comb begin
    for (int k = 0; k < BB_STREAMS; k++) begin
      diag_kept[k] = present[k] && !(in_side.mmse && in_side.zero_norm[k]);
      r_diag[k]    = diag_kept[k] ? qr_round_sat_r(in_data[k][k].re, QR_GUARD) : '0;
      zero_diag[k] = present[k] && r_diag[k] == '0;
    end
    for (int idx = 0; idx < BB_OFFDIAG; idx++) begin
      r_off[idx] = '0;
      if (present[OFF_K[idx]]) begin
        r_off[idx] = {
          qr_round_sat_r(in_data[OFF_J[idx]][OFF_K[idx]].im, QR_GUARD),
          qr_round_sat_r(in_data[OFF_J[idx]][OFF_K[idx]].re, QR_GUARD)
        };
      end
    end
  end

  // Q^H, 14 fraction bits, from the half in which each column travels
  logic [BB_STREAMS-1:0][BB_ANTENNAS-1:0][2*BB_QH_W-1:0] qh;

  always_comb begin
    for (int k = 0; k < BB_STREAMS; k++) begin
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        qr_cplx_t entry;
        entry    = in_data[k][qr_half_pos(QR_COLS + i)];
        qh[k][i] = '0;
        if (present[k]) begin
          qh[k][i] = {
            qr_round_sat16(entry.im, 2 + QR_GUARD), qr_round_sat16(entry.re, 2 + QR_GUARD)
          };
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_lead) begin
      row_q.r_diag    <= r_diag;
      row_q.r_off     <= r_off;
      row_q.zero_diag <= zero_diag;
    end
    for (int k = 0; k < BB_STREAMS; k++) begin
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        if (qr_in_trail(QR_COLS + i) ? in_trail : in_lead) row_q.qh[k][i] <= qh[k][i];
      end
    end
    if (in_trail) begin
      row_q.perm <= in_side.perm;
      row_q.mods <= in_side.mods;
      bank_q     <= in_side.bank;
      addr_q     <= in_side.addr;
    end
  end

  assign out_valid = valid_q;
  assign out_row   = row_q;
  assign out_bank  = bank_q;
  assign out_addr  = addr_q;

`ifndef SYNTHESIS
  a_lead_then_trail :
  assert property (@(posedge clk) disable iff (!rst_n) in_lead |=> in_trail);

  for (genvar k = 0; k < BB_STREAMS; k++) begin : g_absent
    a_absent_identity :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_trail && !present[k] |-> in_side.perm[k] == 2'(k) && in_side.mods[k] == '0);
  end

  for (genvar k = 0; k < BB_STREAMS; k++) begin : g_diag
    a_diag_nonnegative :
    assert property (@(posedge clk) disable iff (!rst_n) in_lead |-> !in_data[k][k].re[QR_W-1]);

    // in MMSE mode only a zero column can have a zero diagonal
    a_mmse_diag :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_lead && in_side.mmse && present[k] |-> zero_diag[k] == in_side.zero_norm[k]);
  end
`endif

endmodule
