// Stage checker bound into the vectoring unit, for the QR bench and its proof
bind bb_cordic_vec bb_cordic_vec_props u_vec_props (
    .clk     (clk),
    .rst_n   (rst_n),
    .lead    (lead),
    .x       (x),
    .y       (y),
    .dir0    (dir0),
    .dir_next(dir_next),
    .stage0  (stage0),
    .state   ({state_q[8], state_q[7], state_q[6], state_q[5], state_q[4], state_q[3],
               state_q[2], state_q[1]}),
    .result  ({g_stage[7].result, g_stage[6].result, g_stage[5].result, g_stage[4].result,
               g_stage[3].result, g_stage[2].result, g_stage[1].result})
);
