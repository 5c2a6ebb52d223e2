// Rotation stages of the CORDIC cell against the arithmetic of bb_qr_pkg
module bb_cordic_props
  import bb_qr_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic     [QR_STAGES-1:0]       valid,
    input qr_pair_t                       in_pair,
    input qr_dir_t                        dir0,
    // entry of stage 0 and d[1] of one-iteration stages unused
    /* verilator lint_off UNUSEDSIGNAL */
    input qr_pair_t [QR_STAGES-1:0]       entry,
    input logic     [QR_STAGES-1:0][1:0]  d,
    /* verilator lint_on UNUSEDSIGNAL */
    input qr_pair_t [QR_STAGES-1:0]       result
);

  for (genvar s = 0; s < QR_STAGES; s++) begin : g_stage
    localparam int unsigned FIRST = qr_rot_first(s);
    localparam int unsigned COUNT = qr_rot_count(s);

    qr_pair_t start;
    logic     start_fits;
    logic     first_d;
    qr_pair_t first;
    logic     first_fits;
    qr_pair_t expected;
    logic     second_fits;

    // Stage 0 is checked from the cell's inputs, so the pre-rotation
    // is covered too.
    if (s == 0) begin : g_pre
      assign start      = qr_pre(in_pair, dir0.pos, dir0.neg);
      assign start_fits = qr_pre_fits(in_pair, dir0.pos, dir0.neg);
      assign first_d    = dir0.d[0];
    end else begin : g_entry
      assign start      = entry[s];
      assign start_fits = 1'b1;
      assign first_d    = d[s][0];
    end

    assign first      = qr_iter(start, FIRST, first_d);
    assign first_fits = qr_iter_fits(start, FIRST, first_d);

    if (COUNT == 2) begin : g_second
      assign expected    = qr_iter(first, FIRST + 1, d[s][1]);
      assign second_fits = qr_iter_fits(first, FIRST + 1, d[s][1]);
    end else begin : g_single
      assign expected    = first;
      assign second_fits = 1'b1;
    end

    // The reference is defined only while none of its steps wraps. Cycles
    // without a pair are left out because the simulator sees X there.
    a_result :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(valid[s] && start_fits && first_fits && second_fits)
                     || result[s] == expected);
  end

endmodule
