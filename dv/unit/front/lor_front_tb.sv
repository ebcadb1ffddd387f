// Flat-port harness around lor_afe_if and lor_rxfront
module lor_front_tb
  import lor_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AFE and PCS
    output logic afe_strobe_o,
    input logic [NumPairs-1:0][AdcW-1:0] afe_adc_i,
    input logic [NumPairs-1:0][TxW-1:0] pcs_tx_i,
    input logic pcs_lpi_i,
    input logic pcs_data_start_i,
    input logic realign_valid_i,
    input logic realign_forward_i,
    input logic signed [LineOffW-1:0] line_target_i,
    input logic [NumPairs-1:0][AlignW-1:0] align_i,
    output logic [NumPairs-1:0][SoftW-1:0] pcs_rx_soft_o,
    output logic [NumPairs-1:0][DecW-1:0] pcs_rx_dec_o,
    output logic [NumPairs-1:0] pcs_rx_erasure_o,
    output logic pcs_rx_valid_o,

    // Time base and captures
    output logic tb_run_o,
    output logic tb_win_edge_o,
    output logic [SlotW-1:0] tb_slot_o,
    output logic [PhaseW-1:0] tb_phase_o,
    output logic [NumPairs-1:0][AdcW-1:0] adc_s0_o,
    output logic [NumPairs-1:0][TxLineDepth-1:0][TxW-1:0] txline_s0_o,
    output logic signed [LineOffW-1:0] line_offset_o,
    output logic lpi_s0_o,
    output logic data_start_s0_o,

    // Configuration fields
    input logic [NumPairs-1:0][SkewW-1:0] cfg_skew_i,
    input logic [NumPairs-1:0][PairIdxW-1:0] cfg_pair_map_i,
    input logic [NumPairs-1:0] cfg_polarity_i,
    input logic [GainW-1:0] cfg_gain_init_i,
    input logic [4:0] cfg_gain_shift_i,
    input logic [4:0] cfg_blw_shift_i,
    input logic [AdcW-1:0] cfg_agc_high_i,
    input logic [AdcW-1:0] cfg_agc_low_i,
    input logic [ClipHoldW-1:0] cfg_clip_hold_i,

    // Sequencer
    input logic [3:0] seq_state_i,
    input logic seq_restart_i,
    input logic seq_agc_i,
    input logic seq_gain_i,
    input logic seq_blw_i,

    // Cancellers
    input logic [NumPairs-1:0][EstW-1:0] ec_est_i,
    input logic [ NumNext-1:0][EstW-1:0] nx_est_i,

    // Slicer
    input logic [NumPairs-1:0][SoftW-1:0] slc_soft_i,
    input logic [NumPairs-1:0][DecW-1:0] slc_dec_i,
    input logic [NumPairs-1:0] slc_erasure_i,
    input logic [NumPairs-1:0] slc_valid_i,
    input logic [NumPairs-1:0][ErrW-1:0] slc_err_i,
    input logic [NumPairs-1:0][SoftW-1:0] slc_unreduced_i,
    input logic [NumPairs-1:0] slc_qualify_i,

    // Front end
    output logic [NumPairs-1:0][FfeInW-1:0] ffe_x_o,
    output logic [NumPairs-1:0][PgaW-1:0] pga_o,
    output logic [NumPairs-1:0] clip_block_o,
    output logic [NumPairs-1:0][ClipCountW-1:0] clip_count_o,
    output logic clip_event_o,
    output logic [NumPairs-1:0][GainW-1:0] gain_o
);

  timebase_t tb;
  csr_cfg_t cfg;
  loop_ctrl_t loop;
  slicer_out_t [NumPairs-1:0] slc;
  realign_t realign;
  align_status_t align;

  always_comb begin
    cfg = '0;
    cfg.skew = cfg_skew_i;
    cfg.pair_map = cfg_pair_map_i;
    cfg.polarity = cfg_polarity_i;
    cfg.gain_init = cfg_gain_init_i;
    cfg.gain_shift = cfg_gain_shift_i;
    cfg.blw_shift = cfg_blw_shift_i;
    cfg.agc_high = cfg_agc_high_i;
    cfg.agc_low = cfg_agc_low_i;
    cfg.clip_hold = cfg_clip_hold_i;

    loop = '0;
    loop.agc = seq_agc_i;
    loop.gain = seq_gain_i;
    loop.blw = seq_blw_i;

    realign = '0;
    realign.valid = realign_valid_i;
    realign.forward = realign_forward_i;

    align = '0;
    align.pair = align_i;

    slc = '0;
    for (int p = 0; p < NumPairs; p++) begin
      slc[p].soft_value = slc_soft_i[p];
      slc[p].dec = slc_dec_i[p];
      slc[p].erasure = slc_erasure_i[p];
      slc[p].valid = slc_valid_i[p];
      slc[p].err = slc_err_i[p];
      slc[p].unreduced = slc_unreduced_i[p];
    end
  end

  lor_afe_if u_afe_if (
      .clk_i(clk),
      .rst_ni(rst_n),
      .afe_strobe_o(afe_strobe_o),
      .afe_adc_i(afe_adc_i),
      .pcs_tx_i(pcs_tx_i),
      .pcs_lpi_i(pcs_lpi_i),
      .pcs_data_start_i(pcs_data_start_i),
      .ted_afe_realign_i(realign),
      .ted_afe_line_target_i(line_target_i),
      .align_all_status_i(align),
      .cfg_i(cfg),
      .afe_all_tb_o(tb),
      .afe_rxf_adc_s0_o(adc_s0_o),
      .afe_all_txline_s0_o(txline_s0_o),
      .afe_all_line_offset_o(line_offset_o),
      .afe_seq_lpi_s0_o(lpi_s0_o),
      .afe_seq_data_start_s0_o(data_start_s0_o),
      .slc_afe_out_s9_i(slc),
      .pcs_rx_soft_o(pcs_rx_soft_o),
      .pcs_rx_dec_o(pcs_rx_dec_o),
      .pcs_rx_erasure_o(pcs_rx_erasure_o),
      .pcs_rx_valid_o(pcs_rx_valid_o)
  );

  lor_rxfront u_rxfront (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tb_i(tb),
      .cfg_i(cfg),
      .seq_rxf_state_i(seq_state_e'(seq_state_i)),
      .seq_rxf_restart_i(seq_restart_i),
      .seq_rxf_loop_i(loop),
      .afe_rxf_adc_s0_i(adc_s0_o),
      .ec_rxf_est_s4_i(ec_est_i),
      .nx_rxf_est_s4_i(nx_est_i),
      .slc_rxf_out_s9_i(slc),
      .slc_rxf_qualify_i(slc_qualify_i),
      .rxf_ffe_x_s6_o(ffe_x_o),
      .rxf_afe_pga_o(pga_o),
      .rxf_slc_clip_block_o(clip_block_o),
      .rxf_csr_clip_count_o(clip_count_o),
      .rxf_csr_clip_event_o(clip_event_o),
      .rxf_csr_gain_o(gain_o)
  );

  assign tb_run_o = tb.run;
  assign tb_win_edge_o = tb.win_edge;
  assign tb_slot_o = tb.slot;
  assign tb_phase_o = tb.phase;

endmodule
