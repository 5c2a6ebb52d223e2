// Word bounds of the rotation cell's stages and gain correction
module bb_rot_range_props
  import bb_qr_pkg::*;
  import bb_cordic_range_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic     [QR_STAGES-1:0]      valid,
    input qr_pair_t                      in_pair,
    input qr_dir_t                       dir0,
    // entry of stage 0 and d[1] of one-iteration stages unused
    /* verilator lint_off UNUSEDSIGNAL */
    input qr_pair_t [QR_STAGES-1:0]      entry,
    input logic     [QR_STAGES-1:0][1:0] d,
    /* verilator lint_on UNUSEDSIGNAL */
    input qr_pair_t [QR_STAGES-1:0]      result,
    input qr_pair_t                      gain_in,
    input logic                          clear_u,
    input logic                          clear_v,
    input qr_pair_t                      gain_out
);

  if (RANGE_ROTATED > RANGE_WORD) begin : g_bound_check
    $error("rotated bound %0d exceeds the working word", RANGE_ROTATED);
  end

  // stages
  for (genvar s = 0; s < QR_STAGES; s++) begin : g_stage
    localparam int unsigned FIRST = qr_rot_first(s);
    localparam int unsigned COUNT = qr_rot_count(s);
    localparam longint IN_BOUND = range_after(FIRST);
    localparam longint OUT_BOUND = range_after(FIRST + COUNT);

    qr_pair_t start;
    logic     start_in;
    logic     start_fits;
    /* verilator lint_off UNUSEDSIGNAL */  // read by two-iteration stages only
    qr_pair_t first;
    /* verilator lint_on UNUSEDSIGNAL */
    logic     first_fits;
    logic     second_fits;

    if (s == 0) begin : g_pre
      assign start      = qr_pre(in_pair, dir0.pos, dir0.neg);
      assign start_in   = range_input_within(in_pair);
      assign start_fits = qr_pre_fits(in_pair, dir0.pos, dir0.neg);
      assign first      = qr_iter(start, FIRST, dir0.d[0]);
      assign first_fits = qr_iter_fits(start, FIRST, dir0.d[0]);
    end else begin : g_entry
      assign start      = entry[s];
      assign start_in   = range_pair_within(entry[s], IN_BOUND);
      assign start_fits = 1'b1;
      assign first      = qr_iter(start, FIRST, d[s][0]);
      assign first_fits = qr_iter_fits(start, FIRST, d[s][0]);
    end

    if (COUNT == 2) begin : g_second
      assign second_fits = qr_iter_fits(first, FIRST + 1, d[s][1]);
    end else begin : g_single
      assign second_fits = 1'b1;
    end

    // The proof of stage s assumes a_in, which is a_out of stage s - 1 one
    // cycle earlier, or the step's input bound at stage 0.
    a_in :
    assert property (@(posedge clk) disable iff (!rst_n) !valid[s] || start_in);

    a_out :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !valid[s] || (start_fits && first_fits && second_fits
                                  && range_pair_within(result[s], OUT_BOUND)));
  end

  // gain correction, one cycle after the last stage
  logic gain_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_valid <= 1'b0;
    end else begin
      gain_valid <= valid[QR_STAGES-1];
    end
  end

  bb_gain_range_props u_gain_u (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (gain_valid),
      .z     (gain_in.u),
      .clear (clear_u),
      .result(gain_out.u)
  );

  bb_gain_range_props u_gain_v (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (gain_valid),
      .z     (gain_in.v),
      .clear (clear_v),
      .result(gain_out.v)
  );

endmodule
