// Slicer checker binding
bind lor_slc_pair lor_slicer_chk u_slicer_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_slot_i(tb_slot_i),
    .tb_win_edge_i(tb_win_edge_i),
    .slc_all_out_s9_o(slc_all_out_s9_o),
    .slc_lms_dec_hist_s9_o(slc_lms_dec_hist_s9_o),
    .dfe_slc_tap_i(dfe_slc_tap_i),
    .x_hist_q(x_hist_q),
    .data_unreduced_q(data_unreduced_q),
    .rebuilt(rebuilt)
);
