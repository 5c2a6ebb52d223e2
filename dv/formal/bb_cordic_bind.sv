// Stage checker bound into the rotation cell, for its proof only
bind bb_cordic_rot bb_cordic_props u_cordic_props (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (valid),
    .in_pair(in_pair),
    .dir0   (dir0),
    .entry  ({g_stage[9].entry, g_stage[8].entry, g_stage[7].entry, g_stage[6].entry,
              g_stage[5].entry, g_stage[4].entry, g_stage[3].entry, g_stage[2].entry,
              g_stage[1].entry, g_stage[0].entry}),
    .d      ({2'(g_stage[9].d), 2'(g_stage[8].d), 2'(g_stage[7].d), 2'(g_stage[6].d),
              2'(g_stage[5].d), 2'(g_stage[4].d), 2'(g_stage[3].d), 2'(g_stage[2].d),
              2'(g_stage[1].d), 2'(g_stage[0].d)}),
    .result ({g_stage[9].result, g_stage[8].result, g_stage[7].result, g_stage[6].result,
              g_stage[5].result, g_stage[4].result, g_stage[3].result, g_stage[2].result,
              g_stage[1].result, g_stage[0].result})
);
