// Realignment block checker binding
bind lor_slicer lor_slicer_realign_chk u_slicer_realign_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .ted_slc_realign_i(ted_slc_realign_i),
    .slc_all_qualify_o(slc_all_qualify_o),
    .slc_mon_realign_block_o(slc_mon_realign_block_o)
);
