// Timing loop checker binding
bind lor_ted lor_ted_chk u_lor_ted_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tb_i(tb_i),
    .cfg_i(cfg_i),
    .seq_ted_loop_i(seq_ted_loop_i),
    .seq_ted_restart_i(seq_ted_restart_i),
    .slc_ted_out_s9_i(slc_ted_out_s9_i),
    .slc_ted_qualify_i(slc_ted_qualify_i),
    .ted_afe_phase_o(ted_afe_phase_o),
    .integ_step_q(integ_step_q),
    .prop_step_q(prop_step_q),
    .integ_q(integ_q),
    .phase_q(phase_q)
);
