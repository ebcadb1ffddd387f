// Sequencer checker binding
bind lor_seq lor_seq_chk u_lor_seq_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .cfg_i(cfg_i),
    .afe_seq_lpi_s0_i(afe_seq_lpi_s0_i),
    .afe_seq_data_start_s0_i(afe_seq_data_start_s0_i),
    .mon_seq_mse_i(mon_seq_mse_i),
    .ted_seq_line_block_i(ted_seq_line_block_i),
    .align_seq_quiet_i(align_seq_quiet_i),
    .seq_all_state_o(seq_all_state_o),
    .seq_lms_group_o(seq_lms_group_o),
    .seq_all_loop_o(seq_all_loop_o),
    .seq_all_restart_o(seq_all_restart_o),
    .seq_csr_export_ready_o(seq_csr_export_ready_o),
    .seq_pcs_tx_mode_o(seq_pcs_tx_mode_o),
    .seq_csr_mse_alarm_o(seq_csr_mse_alarm_o),
    .seq_csr_restart_count_o(seq_csr_restart_count_o),
    .seq_csr_retrain_count_o(seq_csr_retrain_count_o),
    .seq_csr_irq_o(seq_csr_irq_o)
);
