// QR checker bound into the unit, for its bench and its proof
bind bb_qr bb_qr_props u_qr_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .accept      (accept),
    .in_bank     (in_req.bank),
    .in_addr     (in_req.addr),
    .out_valid   (out_valid),
    .out_bank    (out_rsp.bank),
    .out_addr    (out_rsp.addr),
    .occupancy   ()
);
