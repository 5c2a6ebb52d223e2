// Property checkers bound into the design, for proofs and every top-level simulation

bind bb_mimo_top bb_top_props #(
    .CFG(CFG)
) u_top_props (
    .clk              (clk),
    .rst_n            (rst_n_sync),
    .join_valid       (u_ingest.u_data.accept),
    .join_user        (u_ingest.u_data.rx_user),
    .join_last        (u_ingest.u_data.rx_last),
    .arrive_valid     (u_output.s3_valid),
    .arrive_user      (u_output.s3_entry.user),
    .arrive_last      (u_output.s3_entry.last),
    .buffer_empty     (u_output.occupancy == '0 && !u_output.head0_valid),
    .symbol_affected  (u_output.affected),
    .m_axis_llr_tvalid(m_axis_llr_tvalid),
    .m_axis_llr_tuser (m_axis_llr_user),
    .m_axis_llr_tlast (m_axis_llr_tlast)
);

bind bb_chan_mem bb_bank_props #(
    .BANKS(BANKS)
) u_bank_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .claim       (claim),
    .claim_bank  (claim_bank),
    .qr_write    (qr_write),
    .vec_read    (vec_read),
    .bank_release(bank_release),
    .bank_free   (bank_free),
    .bank_ready  (bank_ready)
);

bind bb_desc_queue bb_queue_props #(
    .CFG    (CFG),
    .ENTRY_W($bits(entry_t))
) u_queue_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .desc_push     (desc_push),
    .desc          (desc),
    .valid_q       (valid_q),
    .entry_q       (entry_q),
    .entry_upd     (entry_upd),
    .count_q       (count_q),
    .chan_take     (chan_take),
    .chan_hit      (chan_hit),
    .chan_idx      (chan_idx),
    .chan_skip     (chan_skip),
    .chan_take_drop(chan_take_drop),
    .chan_take_bank(chan_take_bank),
    .chan_probe_start(chan_probe_start),
    .data_take     (data_take),
    .data_hit      (data_hit),
    .data_idx      (data_idx),
    .data_skip     (data_skip),
    .data_hit_tag  (data_hit_tag),
    .open_any      (open_any),
    .data_open_tag (data_open_tag),
    .data_finish   (data_finish),
    .data_release  (data_release),
    .data_release_tag(data_release_tag),
    .data_probe_open(data_probe_open),
    .bank_release  (bank_release),
    .bank_ready    (bank_ready),
    .overdue       (overdue_q),
    .leave         (leave),
    .evict         (evict)
);
