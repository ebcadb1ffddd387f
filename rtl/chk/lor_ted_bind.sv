// Timing loop checker binding
bind lor_ted lor_ted_chk u_lor_ted_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .cfg_i(cfg_i),
    .seq_ted_loop_i(seq_ted_loop_i),
    .seq_ted_state_i(seq_ted_state_i),
    .seq_ted_restart_i(seq_ted_restart_i),
    .mon_ted_diag_busy_i(mon_ted_diag_busy_i),
    .mon_ted_mse_i(mon_ted_mse_i),
    .slc_ted_out_s9_i(slc_ted_out_s9_i),
    .slc_ted_qualify_i(slc_ted_qualify_i),
    .ted_afe_phase_o(ted_afe_phase_o),
    .ted_all_realign_o(ted_all_realign_o),
    .ted_csr_phase_acquired_o(ted_csr_phase_acquired_o),
    .ted(ted),
    .integ_floor_q(integ_floor_q),
    .integ_round_q(integ_round_q),
    .phase_next(phase_next),
    .integ_q(integ_q),
    .phase_q(phase_q),
    .follow_pos_q(follow_pos_q)
);
