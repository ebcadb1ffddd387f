// Lorient-EC receive DSP top level
module lor_top
  import lor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AFE
    output logic afe_strobe_o,
    input logic [NumPairs-1:0][AdcW-1:0] afe_adc_i,
    output logic [NumPairs-1:0][PgaW-1:0] afe_pga_code_o,
    output logic [PhaseCodeW-1:0] afe_phase_code_o,
    output logic afe_role_master_o,

    // PCS transmit
    input logic [NumPairs-1:0][TxW-1:0] pcs_tx_i,

    // PCS receive
    output logic [NumPairs-1:0][SoftW-1:0] pcs_rx_soft_o,
    output logic [NumPairs-1:0][DecW-1:0] pcs_rx_dec_o,
    output logic [NumPairs-1:0] pcs_rx_erasure_o,
    output logic pcs_rx_valid_o,
    output logic [3:0] pcs_seq_state_o,
    output logic [1:0] pcs_tx_mode_o,
    input logic pcs_lpi_i,
    input logic pcs_data_start_i,

    // APB4
    input logic [15:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,

    output logic irq_o
);

  // Resets
  logic csr_rst_n;
  logic dp_rst_n;
  logic csr_rst_soft_reset;

  lor_rst_sync u_csr_rst_sync (
      .clk_i  (clk),
      .arst_ni(rst_n),
      .srst_i (1'b0),
      .rst_no (csr_rst_n)
  );

  lor_rst_sync u_dp_rst_sync (
      .clk_i  (clk),
      .arst_ni(rst_n),
      .srst_i (csr_rst_soft_reset),
      .rst_no (dp_rst_n)
  );

  logic dp_csr_ready_q;

  lor_rst_done u_dp_rst_done (
      .clk_i (clk),
      .rst_ni(dp_rst_n),
      .done_o(dp_csr_ready_q)
  );

  // Interconnect
  timebase_t afe_all_tb;
  csr_cfg_t csr_all_cfg_q;
  logic [NumPairs-1:0][AdcW-1:0] afe_rxf_adc_s0;
  logic [NumPairs-1:0][TxLineDepth-1:0][TxW-1:0] afe_all_txline_s0;
  logic afe_seq_lpi_s0;
  logic afe_seq_data_start_s0;

  logic [NumPairs-1:0][EstW-1:0] ec_rxf_est_s4;
  logic [NumNext-1:0][EstW-1:0] nx_rxf_est_s4;
  logic [NumPairs-1:0][FfeInW-1:0] rxf_ffe_x_s6;
  logic [NumPairs-1:0] rxf_slc_clip_block_q;
  logic [NumPairs-1:0][ClipCountW-1:0] rxf_csr_clip_count_q;
  logic [NumPairs-1:0][GainW-1:0] rxf_csr_gain_q;
  logic rxf_csr_clip_event;

  logic [NumPairs-1:0][SoftW-1:0] ffe_all_soft_s8;
  logic [NumPairs-1:0][FfeLineDepth-1:0][FfeInW-1:0] ffe_lms_xline_s6;

  slicer_out_t [NumPairs-1:0] slc_all_out_s9;
  logic [NumPairs-1:0] slc_all_qualify;
  logic slc_mon_realign_block;
  logic [NumPairs-1:0][DfeTaps-1:0] slc_lms_dec_hist_s9;

  seq_state_e seq_all_state_q;
  group_ctrl_t [NumGroups-1:0] seq_lms_group_q;
  loop_ctrl_t seq_all_loop_q;
  logic seq_csr_export_ready_q;
  logic seq_all_restart_q;

  logic [PhaseCodeW-1:0] ted_afe_phase_q;
  realign_t ted_all_realign_q;
  logic ted_csr_phase_acquired_q;
  logic ted_seq_line_block;
  logic ted_csr_line_block_q;
  logic ted_csr_freq_locked_q;
  logic [TedGearW-1:0] ted_csr_gear_q;
  irq_events_t ted_csr_irq;
  logic signed [LineOffW-1:0] ted_afe_line_target;
  logic signed [LineOffW-1:0] afe_all_line_offset;
  align_status_t align_all_status;
  align_move_t align_all_move;
  logic [NumPairs-1:0] align_slc_follow;
  logic align_seq_quiet;
  logic [NumPairs-1:0][DfeW-1:0] slc_align_tap;
  logic [NumPairs-1:0][FfeW-1:0] ffe_align_pre;
  logic [NumPairs-1:0][FfeW-1:0] ffe_align_post;
  logic [NumPairs-1:0] slc_mon_align_block;
  logic mon_csr_diag_busy_q;
  logic [NumPairs-1:0][PgaW-1:0] rxf_afe_pga_q;
  logic [NumPairs-1:0][31:0] mon_csr_mse_q;
  logic [NumPairs-1:0][ClipCountW-1:0] mon_csr_impulse_count_q;

  // LMS update ports
  logic [NumPairs-1:0][EcLmsLanes-1:0][CoefW-1:0] ec_lms_coef;
  logic [NumPairs-1:0][EcLmsLanes-1:0][CoefW-1:0] lms_ec_coef;
  logic [NumPairs-1:0][EcLmsLanes-1:0] lms_ec_wen;
  logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] nx_lms_coef;
  logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] lms_nx_coef;
  logic [NumNext-1:0][LmsLanesPerNext-1:0] lms_nx_wen;
  logic [NumPairs-1:0][FfeLmsLanes-1:0][CoefW-1:0] ffe_lms_coef;
  logic [NumPairs-1:0][FfeLmsLanes-1:0][CoefW-1:0] lms_ffe_coef;
  logic [NumPairs-1:0][FfeLmsLanes-1:0] lms_ffe_wen;
  logic [DfeLmsLanes-1:0][CoefW-1:0] slc_lms_coef;
  logic [DfeLmsLanes-1:0][CoefW-1:0] lms_slc_coef;
  logic [DfeLmsLanes-1:0] lms_slc_wen;
  logic [DfeLmsLanes-1:0] lms_slc_owned;

  csr_status_t dp_csr_status;

  // Symbol interface, delay lines and output side
  lor_afe_if u_afe_if (
      .clk_i(clk),
      .rst_ni(dp_rst_n),
      .afe_strobe_o(afe_strobe_o),
      .afe_adc_i(afe_adc_i),
      .pcs_tx_i(pcs_tx_i),
      .pcs_lpi_i(pcs_lpi_i),
      .pcs_data_start_i(pcs_data_start_i),
      .ted_afe_realign_i(ted_all_realign_q),
      .ted_afe_line_target_i(ted_afe_line_target),
      .align_all_status_i(align_all_status),
      .cfg_i(csr_all_cfg_q),
      .afe_all_tb_o(afe_all_tb),
      .afe_rxf_adc_s0_o(afe_rxf_adc_s0),
      .afe_all_txline_s0_o(afe_all_txline_s0),
      .afe_all_line_offset_o(afe_all_line_offset),
      .afe_seq_lpi_s0_o(afe_seq_lpi_s0),
      .afe_seq_data_start_s0_o(afe_seq_data_start_s0),
      .slc_afe_out_s9_i(slc_all_out_s9),
      .pcs_rx_soft_o(pcs_rx_soft_o),
      .pcs_rx_dec_o(pcs_rx_dec_o),
      .pcs_rx_erasure_o(pcs_rx_erasure_o),
      .pcs_rx_valid_o(pcs_rx_valid_o)
  );

  // Echo cancellers
  lor_ec u_ec (
      .clk_i(clk),
      .rst_ni(dp_rst_n),
      .tb_i(afe_all_tb),
      .afe_ec_txline_s0_i(afe_all_txline_s0),
      .ec_rxf_est_s4_o(ec_rxf_est_s4),
      .ec_lms_coef_o(ec_lms_coef),
      .lms_ec_coef_i(lms_ec_coef),
      .lms_ec_wen_i(lms_ec_wen)
  );

  // NEXT cancellers
  lor_next u_next (
      .clk_i(clk),
      .rst_ni(dp_rst_n),
      .tb_i(afe_all_tb),
      .afe_nx_txline_s0_i(afe_all_txline_s0),
      .nx_rxf_est_s4_o(nx_rxf_est_s4),
      .nx_lms_coef_o(nx_lms_coef),
      .lms_nx_coef_i(lms_nx_coef),
      .lms_nx_wen_i(lms_nx_wen)
  );

  // Summing junction, gain, AGC, BLW and clip detection
  lor_rxfront u_rxfront (
      .clk_i(clk),
      .rst_ni(dp_rst_n),
      .tb_i(afe_all_tb),
      .cfg_i(csr_all_cfg_q),
      .seq_rxf_state_i(seq_all_state_q),
      .seq_rxf_restart_i(seq_all_restart_q),
      .seq_rxf_loop_i(seq_all_loop_q),
      .afe_rxf_adc_s0_i(afe_rxf_adc_s0),
      .ec_rxf_est_s4_i(ec_rxf_est_s4),
      .nx_rxf_est_s4_i(nx_rxf_est_s4),
      .slc_rxf_out_s9_i(slc_all_out_s9),
      .slc_rxf_qualify_i(slc_all_qualify),
      .rxf_ffe_x_s6_o(rxf_ffe_x_s6),
      .rxf_afe_pga_o(rxf_afe_pga_q),
      .rxf_slc_clip_block_o(rxf_slc_clip_block_q),
      .rxf_csr_clip_count_o(rxf_csr_clip_count_q),
      .rxf_csr_clip_event_o(rxf_csr_clip_event),
      .rxf_csr_gain_o(rxf_csr_gain_q)
  );

  // Feedforward equalizers
  lor_ffe u_ffe (
      .clk_i(clk),
      .rst_ni(dp_rst_n),
      .tb_i(afe_all_tb),
      .cfg_i(csr_all_cfg_q),
      .ted_ffe_realign_i(ted_all_realign_q),
      .align_ffe_move_i(align_all_move),
      .rxf_ffe_x_s6_i(rxf_ffe_x_s6),
      .ffe_all_soft_s8_o(ffe_all_soft_s8),
      .ffe_lms_xline_s6_o(ffe_lms_xline_s6),
      .ffe_lms_coef_o(ffe_lms_coef),
      .lms_ffe_coef_i(lms_ffe_coef),
      .lms_ffe_wen_i(lms_ffe_wen),
      .ffe_align_pre_o(ffe_align_pre),
      .ffe_align_post_o(ffe_align_post)
  );

  // Slicers and DFE
  lor_slicer u_slicer (
      .clk_i(clk),
      .rst_ni(dp_rst_n),
      .tb_i(afe_all_tb),
      .cfg_i(csr_all_cfg_q),
      .seq_slc_state_i(seq_all_state_q),
      .seq_slc_loop_i(seq_all_loop_q),
      .ted_slc_realign_i(ted_all_realign_q),
      .align_slc_move_i(align_all_move),
      .align_slc_status_i(align_all_status),
      .align_slc_follow_i(align_slc_follow),
      .ffe_slc_soft_s8_i(ffe_all_soft_s8),
      .rxf_slc_clip_block_i(rxf_slc_clip_block_q),
      .rxf_slc_gain_i(rxf_csr_gain_q),
      .slc_all_out_s9_o(slc_all_out_s9),
      .slc_all_qualify_o(slc_all_qualify),
      .slc_mon_realign_block_o(slc_mon_realign_block),
      .slc_mon_align_block_o(slc_mon_align_block),
      .slc_lms_dec_hist_s9_o(slc_lms_dec_hist_s9),
      .slc_align_tap_o(slc_align_tap),
      .slc_lms_coef_o(slc_lms_coef),
      .lms_slc_coef_i(lms_slc_coef),
      .lms_slc_wen_i(lms_slc_wen),
      .lms_slc_owned_i(lms_slc_owned)
  );

  // Shared LMS engine
  coef_req_t csr_lms_coef_req;
  coef_rsp_t lms_csr_coef_rsp;

  lor_lms u_lms (
      .clk_i(clk),
      .rst_ni(dp_rst_n),
      .tb_i(afe_all_tb),
      .cfg_i(csr_all_cfg_q),
      .seq_lms_group_i(seq_lms_group_q),
      .seq_lms_restart_i(seq_all_restart_q),
      .ted_lms_realign_i(ted_all_realign_q),
      .align_lms_move_i(align_all_move),
      .rxf_lms_gain_i(rxf_csr_gain_q),
      .afe_lms_txline_s0_i(afe_all_txline_s0),
      .ffe_lms_xline_s6_i(ffe_lms_xline_s6),
      .slc_lms_out_s9_i(slc_all_out_s9),
      .slc_lms_qualify_i(slc_all_qualify),
      .slc_lms_dec_hist_s9_i(slc_lms_dec_hist_s9),
      .ec_lms_coef_i(ec_lms_coef),
      .lms_ec_coef_o(lms_ec_coef),
      .lms_ec_wen_o(lms_ec_wen),
      .nx_lms_coef_i(nx_lms_coef),
      .lms_nx_coef_o(lms_nx_coef),
      .lms_nx_wen_o(lms_nx_wen),
      .ffe_lms_coef_i(ffe_lms_coef),
      .lms_ffe_coef_o(lms_ffe_coef),
      .lms_ffe_wen_o(lms_ffe_wen),
      .slc_lms_coef_i(slc_lms_coef),
      .lms_slc_coef_o(lms_slc_coef),
      .lms_slc_wen_o(lms_slc_wen),
      .lms_slc_owned_o(lms_slc_owned),
      .csr_lms_coef_req_i(csr_lms_coef_req),
      .lms_csr_coef_rsp_o(lms_csr_coef_rsp)
  );

  // Timing recovery
  lor_ted u_ted (
      .clk_i(clk),
      .rst_ni(dp_rst_n),
      .tb_i(afe_all_tb),
      .cfg_i(csr_all_cfg_q),
      .seq_ted_loop_i(seq_all_loop_q),
      .seq_ted_state_i(seq_all_state_q),
      .seq_ted_restart_i(seq_all_restart_q),
      .mon_ted_diag_busy_i(mon_csr_diag_busy_q),
      .mon_ted_mse_i(mon_csr_mse_q),
      .slc_ted_out_s9_i(slc_all_out_s9),
      .slc_ted_qualify_i(slc_all_qualify),
      .ted_afe_phase_o(ted_afe_phase_q),
      .ted_all_realign_o(ted_all_realign_q),
      .ted_afe_line_target_o(ted_afe_line_target),
      .ted_seq_line_block_o(ted_seq_line_block),
      .ted_csr_line_block_o(ted_csr_line_block_q),
      .ted_csr_freq_locked_o(ted_csr_freq_locked_q),
      .ted_csr_gear_o(ted_csr_gear_q),
      .ted_csr_irq_o(ted_csr_irq),
      .ted_csr_phase_acquired_o(ted_csr_phase_acquired_q)
  );

  // Per-pair symbol alignment
  lor_align u_align (
      .clk_i(clk),
      .rst_ni(dp_rst_n),
      .tb_i(afe_all_tb),
      .cfg_i(csr_all_cfg_q),
      .seq_align_loop_i(seq_all_loop_q),
      .seq_align_state_i(seq_all_state_q),
      .seq_align_restart_i(seq_all_restart_q),
      .ted_align_acquired_i(ted_csr_phase_acquired_q),
      .ted_align_freq_locked_i(ted_csr_freq_locked_q),
      .ffe_align_pre_i(ffe_align_pre),
      .ffe_align_post_i(ffe_align_post),
      .mon_align_mse_i(mon_csr_mse_q),
      .slc_align_tap_i(slc_align_tap),
      .align_all_status_o(align_all_status),
      .align_all_move_o(align_all_move),
      .align_slc_follow_o(align_slc_follow),
      .align_seq_quiet_o(align_seq_quiet)
  );

  // Start-up sequencer
  logic [NumPairs-1:0] seq_csr_mse_alarm_q;
  logic [15:0] seq_csr_restart_count_q;
  logic [15:0] seq_csr_retrain_count_q;
  irq_events_t seq_csr_irq;

  lor_seq u_seq (
      .clk_i(clk),
      .rst_ni(dp_rst_n),
      .tb_i(afe_all_tb),
      .cfg_i(csr_all_cfg_q),
      .afe_seq_lpi_s0_i(afe_seq_lpi_s0),
      .afe_seq_data_start_s0_i(afe_seq_data_start_s0),
      .mon_seq_mse_i(mon_csr_mse_q),
      .ted_seq_line_block_i(ted_seq_line_block),
      .align_seq_quiet_i(align_seq_quiet),
      .seq_all_state_o(seq_all_state_q),
      .seq_lms_group_o(seq_lms_group_q),
      .seq_all_loop_o(seq_all_loop_q),
      .seq_all_restart_o(seq_all_restart_q),
      .seq_csr_export_ready_o(seq_csr_export_ready_q),
      .seq_pcs_tx_mode_o(pcs_tx_mode_o),
      .seq_csr_mse_alarm_o(seq_csr_mse_alarm_q),
      .seq_csr_restart_count_o(seq_csr_restart_count_q),
      .seq_csr_retrain_count_o(seq_csr_retrain_count_q),
      .seq_csr_irq_o(seq_csr_irq)
  );

  // Monitor and cable diagnostics
  logic [NumPairs-1:0][SnrW-1:0] mon_csr_snr_q;
  logic [7:0] mon_csr_diag_tap_q;
  logic [DiagAmpW-1:0] mon_csr_diag_amplitude_q;
  logic [DiagDistW-1:0] mon_csr_diag_distance_q;
  irq_events_t mon_csr_irq;

  lor_mon u_mon (
      .clk_i(clk),
      .rst_ni(dp_rst_n),
      .tb_i(afe_all_tb),
      .cfg_i(csr_all_cfg_q),
      .seq_mon_loop_i(seq_all_loop_q),
      .slc_mon_out_s9_i(slc_all_out_s9),
      .slc_mon_realign_block_i(slc_mon_realign_block),
      .slc_mon_align_block_i(slc_mon_align_block),
      .ec_mon_coef_i(ec_lms_coef),
      .afe_mon_line_offset_i(afe_all_line_offset),
      .mon_csr_mse_o(mon_csr_mse_q),
      .mon_csr_impulse_count_o(mon_csr_impulse_count_q),
      .mon_csr_snr_o(mon_csr_snr_q),
      .mon_csr_diag_busy_o(mon_csr_diag_busy_q),
      .mon_csr_diag_tap_o(mon_csr_diag_tap_q),
      .mon_csr_diag_amplitude_o(mon_csr_diag_amplitude_q),
      .mon_csr_diag_distance_o(mon_csr_diag_distance_q),
      .mon_csr_irq_o(mon_csr_irq)
  );

  // Interrupt events, the clip event goes to lor_csr on its own
  irq_events_t dp_csr_irq_events;

  assign dp_csr_irq_events = seq_csr_irq | mon_csr_irq | ted_csr_irq;

  // Status to the registers
  always_comb begin
    dp_csr_status = '0;
    dp_csr_status.seq_state = seq_all_state_q;
    dp_csr_status.export_ready = seq_csr_export_ready_q;
    dp_csr_status.pga = rxf_afe_pga_q;
    dp_csr_status.phase_code = ted_afe_phase_q;
    dp_csr_status.mse = mon_csr_mse_q;
    dp_csr_status.clip_count = rxf_csr_clip_count_q;
    dp_csr_status.impulse_count = mon_csr_impulse_count_q;
    dp_csr_status.gain = rxf_csr_gain_q;
    dp_csr_status.phase_acquired = ted_csr_phase_acquired_q;
    dp_csr_status.mse_alarm = seq_csr_mse_alarm_q;
    dp_csr_status.restart_count = seq_csr_restart_count_q;
    dp_csr_status.retrain_count = seq_csr_retrain_count_q;
    dp_csr_status.snr = mon_csr_snr_q;
    dp_csr_status.diag_busy = mon_csr_diag_busy_q;
    dp_csr_status.diag_tap = mon_csr_diag_tap_q;
    dp_csr_status.diag_amplitude = mon_csr_diag_amplitude_q;
    dp_csr_status.diag_distance = mon_csr_diag_distance_q;
    dp_csr_status.line_block = ted_csr_line_block_q;
    dp_csr_status.freq_locked = ted_csr_freq_locked_q;
    dp_csr_status.line_offset = afe_all_line_offset;
    dp_csr_status.gear = ted_csr_gear_q;
    dp_csr_status.align_done = align_all_status.done;
    dp_csr_status.align = align_all_status.pair;
  end

  // APB4 registers
  lor_csr u_csr (
      .clk_i(clk),
      .rst_ni(csr_rst_n),
      .paddr_i(paddr_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .irq_o(irq_o),
      .tb_i(afe_all_tb),
      .dp_csr_ready_i(dp_csr_ready_q),
      .dp_csr_status_i(dp_csr_status),
      .rxf_csr_clip_event_i(rxf_csr_clip_event),
      .dp_csr_irq_events_i(dp_csr_irq_events),
      .lms_csr_coef_rsp_i(lms_csr_coef_rsp),
      .csr_lms_coef_req_o(csr_lms_coef_req),
      .csr_rst_soft_reset_o(csr_rst_soft_reset),
      .csr_all_cfg_o(csr_all_cfg_q)
  );

  // AFE and PCS side controls
  assign afe_pga_code_o = rxf_afe_pga_q;
  assign afe_phase_code_o = ted_afe_phase_q;
  assign afe_role_master_o = csr_all_cfg_q.role_master;
  assign pcs_seq_state_o = seq_all_state_q;

endmodule
