// Receive front end
//
// Per pair the summing junction removes the echo, NEXT and baseline-wander
// estimates from the delayed ADC word, and the digital gain scales the
// residual into the FFE input. The gain and wander loops run on the slicer
// error, the AGC loop steps the PGA codes, and the clip logic blocks qualify
// and counts clipped words. A restart window returns the gain, the wander
// estimate, the PGA codes and the AGC block to their reset values.
module lor_rxfront
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Units here key off the slot and the window edge only
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t tb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // The front end reads its gain, wander, AGC and clip fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input csr_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_state_e seq_rxf_state_i,
    input logic seq_rxf_restart_i,
    // The TED, MSE and hold enables belong to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input loop_ctrl_t seq_rxf_loop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumPairs-1:0][AdcW-1:0] afe_rxf_adc_s0_i,
    input logic [NumPairs-1:0][EstW-1:0] ec_rxf_est_s4_i,
    input logic [NumNext-1:0][EstW-1:0] nx_rxf_est_s4_i,
    // The loops use the error and the unreduced decision only
    /* verilator lint_off UNUSEDSIGNAL */
    input slicer_out_t [NumPairs-1:0] slc_rxf_out_s9_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumPairs-1:0] slc_rxf_qualify_i,
    output logic [NumPairs-1:0][FfeInW-1:0] rxf_ffe_x_s6_o,
    output logic [NumPairs-1:0][PgaW-1:0] rxf_afe_pga_o,
    output logic [NumPairs-1:0] rxf_slc_clip_block_o,
    output logic [NumPairs-1:0][ClipCountW-1:0] rxf_csr_clip_count_o,
    output logic rxf_csr_clip_event_o,
    output logic [NumPairs-1:0][GainW-1:0] rxf_csr_gain_o
);

  logic idle;
  logic [NumPairs-1:0] clip;
  // Loop states and clip counters are watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumPairs-1:0][GainAccW-1:0] gain_acc;
  logic [NumPairs-1:0][BlwAccW-1:0] blw_acc;
  logic [NumPairs-1:0][ClipHoldW:0] clip_block_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumPairs-1:0][GainW-1:0] gain;
  logic [NumPairs-1:0][JuncGainW-1:0] junc_gain;
  logic [NumPairs-1:0][EstW-1:0] blw;

  assign idle = seq_rxf_state_i == SeqIdle;

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    lor_rxf_junction u_junction (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .slot_i(tb_i.slot),
        .win_edge_i(tb_i.win_edge),
        .adc_s0_i(afe_rxf_adc_s0_i[p]),
        .ec_s4_i(ec_rxf_est_s4_i[p]),
        .nx_s4_i(nx_rxf_est_s4_i[(NumPairs-1)*p+:NumPairs-1]),
        .blw_s4_i(blw[p]),
        .gain_s5_i(junc_gain[p]),
        .ffe_x_s6_o(rxf_ffe_x_s6_o[p])
    );

    lor_rxf_gain u_gain (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .slot_i(tb_i.slot),
        .win_edge_i(tb_i.win_edge),
        .idle_i(idle),
        .restart_i(seq_rxf_restart_i),
        .enable_i(seq_rxf_loop_i.gain),
        .qualify_i(slc_rxf_qualify_i[p]),
        .init_i(cfg_i.gain_init),
        .shift_i(cfg_i.gain_shift),
        .err_i(slc_rxf_out_s9_i[p].err),
        .unreduced_i(slc_rxf_out_s9_i[p].unreduced),
        .acc_o(gain_acc[p]),
        .junc_gain_o(junc_gain[p]),
        .gain_o(gain[p])
    );

    lor_rxf_blw u_blw (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .slot_i(tb_i.slot),
        .win_edge_i(tb_i.win_edge),
        .restart_i(seq_rxf_restart_i),
        .enable_i(seq_rxf_loop_i.blw),
        .qualify_i(slc_rxf_qualify_i[p]),
        .shift_i(cfg_i.blw_shift),
        .err_i(slc_rxf_out_s9_i[p].err),
        .acc_o(blw_acc[p]),
        .blw_o(blw[p])
    );

    lor_rxf_clip u_clip (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .win_edge_i(tb_i.win_edge),
        .hold_i(cfg_i.clip_hold),
        .adc_s0_i(afe_rxf_adc_s0_i[p]),
        .clip_o(clip[p]),
        .block_count_o(clip_block_count[p]),
        .block_o(rxf_slc_clip_block_o[p]),
        .count_o(rxf_csr_clip_count_o[p])
    );
  end

  assign rxf_csr_gain_o = gain;

  lor_rxf_agc u_agc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .win_edge_i(tb_i.win_edge),
      .restart_i(seq_rxf_restart_i),
      .enable_i(seq_rxf_loop_i.agc),
      .high_i(cfg_i.agc_high),
      .low_i(cfg_i.agc_low),
      .adc_s0_i(afe_rxf_adc_s0_i),
      .pga_o(rxf_afe_pga_o)
  );

  // Clip interrupt pulse, one cycle per window with any clipped word
  logic clip_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_event_q <= 1'b0;
    end else begin
      clip_event_q <= tb_i.win_edge && (|clip);
    end
  end

  assign rxf_csr_clip_event_o = clip_event_q;

endmodule
