// Slicer alignment checker binding
bind lor_slicer lor_slicer_align_chk u_slicer_align_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .align_slc_move_i(align_slc_move_i),
    .slc_all_qualify_o(slc_all_qualify_o),
    .slc_mon_align_block_o(slc_mon_align_block_o),
    .tap_q(tap_q),
    .tap_wen(tap_wen),
    .tap_wdata(tap_wdata)
);
