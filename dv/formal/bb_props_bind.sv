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
    .ENTRY_W($bits(entry_t)),
    .GONE_W ($bits(gone_t))
) u_queue_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .desc_push         (desc_push),
    .desc              (desc),
    .valid_q           (valid_q),
    .entry_q           (entry_q),
    .entry_upd         (entry_upd),
    .count_q           (count_q),
    .chan_probe_id     (chan_probe_id),
    .chan_probe_start  (chan_probe_start),
    .chan_bank_wait    (chan_bank_wait),
    .chan_take         (chan_take),
    .chan_hit          (chan_hit),
    .chan_idx          (chan_idx),
    .chan_skip         (chan_skip),
    .chan_take_drop    (chan_take_drop),
    .chan_take_bank    (chan_take_bank),
    .data_probe_id     (data_probe_id),
    .data_probe_open   (data_probe_open),
    .data_head_valid   (data_head_valid),
    .data_take         (data_take),
    .data_hit          (data_hit),
    .data_idx          (data_idx),
    .data_skip         (data_skip),
    .data_hit_has_bank (data_hit_has_bank),
    .data_hit_tag      (data_hit_tag),
    .open_any          (open_any),
    .data_open_has_bank(data_open_has_bank),
    .data_open_tag     (data_open_tag),
    .data_finish       (data_finish),
    .data_release      (data_release),
    .data_release_tag  (data_release_tag),
    .prior_probe_id    (prior_probe_id),
    .prior_ahead_hit   (prior_ahead_hit),
    .bank_ready        (bank_ready),
    .bank_release      (bank_release),
    .bank_data_done    (bank_data_done),
    .overdue_q         (overdue_q),
    .age_q             (age_q),
    .ev_packet_skipped (ev_packet_skipped),
    .ev_skipped_pkt    (ev_skipped_pkt),
    .leave             (leave),
    .evict             (evict),
    .gone_valid_q      (gone_valid_q),
    .gone_q            (gone_q)
);
