// Monitor checker binding
bind lor_mon lor_mon_chk u_lor_mon_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .cfg_i(cfg_i),
    .seq_mon_loop_i(seq_mon_loop_i),
    .slc_mon_out_s9_i(slc_mon_out_s9_i),
    .slc_mon_realign_block_i(slc_mon_realign_block_i),
    .slc_mon_align_block_i(slc_mon_align_block_i),
    .mon_csr_mse_o(mon_csr_mse_o),
    .mon_csr_impulse_count_o(mon_csr_impulse_count_o),
    .mon_csr_snr_o(mon_csr_snr_o),
    .mon_csr_irq_o(mon_csr_irq_o)
);
