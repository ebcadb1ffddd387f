// Checker binding for lor_afe_if
bind lor_afe_if lor_afe_if_chk u_afe_if_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .slot_i(slot_q),
    .phase_i(phase_q),
    .strobe_i(strobe_q),
    .edge_copies_match_i(capture_edge_q == strobe_q && deskew_edge_q == {NumPairs{strobe_q}} &&
                         buffer_edge_q == {NumPairs{strobe_q}} &&
                         line_edge_q == {(NumPairs * LineGroups) {strobe_q && !line_hold}} &&
                         (!strobe_q || line_advance_q == {(NumPairs * LineGroups) {line_advance}})),
    .run_i(run_q),
    .adc_s0_i(adc_s0_q),
    .tx_i(pcs_tx_i),
    .line_target_i(ted_afe_line_target_i),
    .line_offset_i(afe_all_line_offset_o),
    .txline_i(afe_all_txline_s0_o),
    .skew_i(cfg_i.skew),
    .align_i(align_all_status_i),
    .deskew_valid_i(deskew_valid),
    .deskew_drop_i(deskew_drop),
    .deskew_insert_i(deskew_insert),
    .deskew_depth_i(deskew_depth),
    .deskew_align_i(deskew_align),
    .deskew_ready_i(deskew_ready),
    .deskew_read_i(deskew_read),
    .deskew_read_second_i(deskew_read_second),
    .deskew_fill_i(deskew_fill),
    .deskew_count_i(deskew_count),
    .deskew_count_next_i(deskew_count_next),
    .rx_soft_i(rx_soft_q),
    .rx_dec_i(rx_dec_q),
    .rx_erasure_i(rx_erasure_q),
    .rx_valid_i(rx_valid_q)
);
