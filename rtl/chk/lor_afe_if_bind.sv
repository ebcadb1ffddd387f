// Checker binding for lor_afe_if
bind lor_afe_if lor_afe_if_chk u_afe_if_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .slot_i(slot_q),
    .phase_i(phase_q),
    .strobe_i(strobe_q),
    .edge_copies_match_i(capture_edge_q == strobe_q && deskew_edge_q == {NumPairs{strobe_q}} &&
                         line_edge_q == {(NumPairs * LineGroups) {strobe_q}}),
    .run_i(run_q),
    .adc_s0_i(adc_s0_q),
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
