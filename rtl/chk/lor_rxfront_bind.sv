// Checker binding for lor_rxfront
bind lor_rxfront lor_rxfront_chk u_rxfront_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .idle_i(idle),
    .restart_i(seq_rxf_restart_i),
    .gain_init_i(cfg_i.gain_init),
    .loop_i(seq_rxf_loop_i),
    .qualify_i(slc_rxf_qualify_i),
    .clip_i(clip),
    .clip_block_count_i(clip_block_count),
    .clip_block_i(rxf_slc_clip_block_o),
    .clip_count_i(rxf_csr_clip_count_o),
    .clip_event_i(rxf_csr_clip_event_o),
    .gain_acc_i(gain_acc),
    .blw_acc_i(blw_acc),
    .pga_i(rxf_afe_pga_o),
    .ffe_x_i(rxf_ffe_x_s6_o)
);
