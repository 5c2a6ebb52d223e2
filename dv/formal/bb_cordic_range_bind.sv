// Range checkers of the QR's CORDIC chain, for its bench, the top's and the proofs

// A netlist keeps none of the generate blocks read below.
`ifndef BB_NETLIST

bind bb_qr_sort bb_sort_range_props u_sort_range (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (valid_q),
    .sorted(sorted)
);

bind bb_qr_op bb_step_range_props u_step_range (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_lead || in_trail),
    .in_data  (in_data),
    .out_valid(out_lead || out_trail),
    .out_data (out_data)
);

bind bb_cordic_vec bb_vec_range_props u_vec_range (
    .clk   (clk),
    .rst_n (rst_n),
    .lead  (lead),
    .x     (x),
    .y     (y),
    .stage0(stage0),
    .state ({state_q[8], state_q[7], state_q[6], state_q[5], state_q[4], state_q[3],
             state_q[2], state_q[1], stage0}),
    .result({g_stage[8].result, g_stage[7].result, g_stage[6].result, g_stage[5].result,
             g_stage[4].result, g_stage[3].result, g_stage[2].result, g_stage[1].result,
             stage0})
);

bind bb_cordic_rot bb_rot_range_props u_rot_range (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (valid),
    .in_pair (in_pair),
    .dir0    (dir0),
    .entry   ({g_stage[9].entry, g_stage[8].entry, g_stage[7].entry, g_stage[6].entry,
               g_stage[5].entry, g_stage[4].entry, g_stage[3].entry, g_stage[2].entry,
               g_stage[1].entry, g_stage[0].entry}),
    .d       ({2'(g_stage[9].d), 2'(g_stage[8].d), 2'(g_stage[7].d), 2'(g_stage[6].d),
               2'(g_stage[5].d), 2'(g_stage[4].d), 2'(g_stage[3].d), 2'(g_stage[2].d),
               2'(g_stage[1].d), 2'(g_stage[0].d)}),
    .result  ({g_stage[9].result, g_stage[8].result, g_stage[7].result, g_stage[6].result,
               g_stage[5].result, g_stage[4].result, g_stage[3].result, g_stage[2].result,
               g_stage[1].result, g_stage[0].result}),
    .gain_in (stage_q[QR_STAGES]),
    .clear_u (clear_u),
    .clear_v (clear_v),
    .gain_out(out_pair)
);

`endif
