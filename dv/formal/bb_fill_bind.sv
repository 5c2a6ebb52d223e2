// QR rows in flight to the banks, checked in every top-level simulation
bind bb_mimo_top bb_fill_props u_fill_props (
    .clk         (clk),
    .rst_n       (rst_n_sync),
    .qr_in_valid (qr_in_valid),
    .qr_in_ready (qr_in_ready),
    .qr_in_bank  (qr_in_req.bank),
    .qr_in_addr  (qr_in_req.addr),
    .qr_out_valid(qr_out_valid),
    .qr_out_bank (qr_out_rsp.bank),
    .qr_out_addr (qr_out_rsp.addr),
    .chan_state  (u_ingest.u_chan.state_q),
    .chan_bank   (u_ingest.u_chan.bank_q),
    .chan_index  (u_ingest.u_chan.index_q),
    .bank_state  (u_chan_mem.state_q),
    .bank_ended  (u_chan_mem.ended_q),
    .bank_kept   (u_chan_mem.kept_q),
    .bank_written(u_chan_mem.written_q)
);
