// Sequencer checker
// The reset both disables the assertions and clears the flops asynchronously
// verilator lint_off SYNCASYNCNET
module lor_seq_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    input logic afe_seq_lpi_s0_i,
    input logic afe_seq_data_start_s0_i,
    input logic [NumPairs-1:0][31:0] mon_seq_mse_i,
    input logic ted_seq_line_block_i,
    input logic align_seq_quiet_i,
    input seq_state_e seq_all_state_o,
    input group_ctrl_t [NumGroups-1:0] seq_lms_group_o,
    input loop_ctrl_t seq_all_loop_o,
    input logic seq_all_restart_o,
    input logic seq_csr_export_ready_o,
    input logic [1:0] seq_pcs_tx_mode_o,
    input logic [NumPairs-1:0] seq_csr_mse_alarm_o,
    input logic [15:0] seq_csr_restart_count_o,
    input logic [15:0] seq_csr_retrain_count_o,
    input irq_events_t seq_csr_irq_o
);

  // Checks start once a reset has been seen, so the unknown contents before
  // the first reset do not count
  logic reset_seen_q;
  logic checks_off;

  initial reset_seen_q = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
  end

  assign checks_off = !rst_ni || !reset_seen_q;

  localparam int unsigned DurW = 20;

  logic window_load;
  seq_state_e state;
  logic line_restart;

  assign window_load = tb_i.win_edge & tb_i.run;
  assign state = seq_all_state_o;
  assign line_restart = ted_seq_line_block_i && (state inside {[SeqAgc : SeqExport]});

  // Only the DFE phase waits for a quiet alignment
  logic end_allowed;

  assign end_allowed = (state != SeqDfe) || align_seq_quiet_i;

  function automatic seq_state_e successor(seq_state_e current);
    unique case (current)
      SeqIdle: return SeqAgc;
      SeqAgc: return SeqEcho;
      SeqEcho: return SeqFfe;
      SeqFfe: return SeqNext;
      SeqNext: return SeqDfe;
      SeqDfe: return SeqExport;
      SeqExport: return SeqData;
      SeqData: return SeqQuiet;
      SeqQuiet: return SeqRefresh;
      SeqRefresh: return SeqData;
      default: return SeqIdle;
    endcase
  endfunction

  function automatic logic [DurW-1:0] duration_of(seq_state_e current, csr_cfg_t cfg);
    unique case (current)
      SeqAgc: return cfg.dur_agc;
      SeqEcho: return cfg.dur_echo;
      SeqFfe: return cfg.dur_ffe;
      SeqNext: return cfg.dur_next;
      SeqDfe: return cfg.dur_dfe;
      SeqRefresh: return cfg.dur_refresh;
      default: return '0;
    endcase
  endfunction

  function automatic logic is_timed(seq_state_e current);
    return current inside {SeqAgc, SeqEcho, SeqFfe, SeqNext, SeqDfe, SeqRefresh};
  endfunction

  function automatic logic is_adaptive(seq_state_e current);
    return current inside {SeqEcho, SeqFfe, SeqNext, SeqDfe};
  endfunction

  function automatic logic [31:0] threshold_of(seq_state_e current, csr_cfg_t cfg);
    unique case (current)
      SeqEcho: return cfg.mse_threshold[ThreshEcho];
      SeqFfe:  return cfg.mse_threshold[ThreshFfe];
      SeqNext: return cfg.mse_threshold[ThreshNext];
      SeqDfe:  return cfg.mse_threshold[ThreshDfe];
      default: return '0;
    endcase
  endfunction

  // All pairs below a threshold, in plain integer compares
  function automatic logic all_below(logic [NumPairs-1:0][31:0] mse, logic [31:0] threshold);
    logic below = 1'b1;
    for (int p = 0; p < NumPairs; p++) begin
      if (longint'(mse[p]) >= longint'(threshold)) below = 1'b0;
    end
    return below;
  endfunction

  // Windows spent in the current state, counted apart from the design. The
  // length check is dropped for a phase whose duration was reprogrammed.
  seq_state_e state_prev_q;
  logic [DurW-1:0] duration_prev_q;
  logic [DurW:0] windows_q;
  logic duration_moved_q;
  logic [DurW-1:0] duration;
  logic [DurW:0] plain_length;
  logic [DurW:0] length;
  logic entered;

  // AGC begun by a restart window, held until the state moves on
  logic restart_agc;
  logic restart_agc_q;

  assign restart_agc = (state == SeqAgc) && (seq_all_restart_o || restart_agc_q);

  assign duration = duration_of(state, cfg_i);
  assign plain_length = (duration == '0) ? (DurW + 1)'(1) : {1'b0, duration};
  assign length = (restart_agc && plain_length < (DurW + 1)'(RestartAgcWindows)) ?
      (DurW + 1)'(RestartAgcWindows) : plain_length;
  assign entered = (state != state_prev_q);

  // Convergence seen in this window, from the MSE and thresholds held in it
  logic [DurW:0] settle;
  logic converged;
  logic settled;

  assign settle = (DurW + 1)'(1) << (int'(cfg_i.mse_shift) + 2);
  assign settled = windows_q + 1'b1 >= settle;
  assign converged = is_adaptive(
      state
  ) && settled && threshold_of(
      state, cfg_i
  ) != '0 && all_below(
      mon_seq_mse_i, threshold_of(state, cfg_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_prev_q <= SeqIdle;
      duration_prev_q <= '0;
      windows_q <= '0;
      duration_moved_q <= 1'b0;
      restart_agc_q <= 1'b0;
    end else begin
      state_prev_q <= state;
      duration_prev_q <= duration;
      restart_agc_q <= restart_agc;
      // A restart starts the AGC phase again, even from AGC itself
      if (entered || (window_load && line_restart)) begin
        windows_q <= '0;
        duration_moved_q <= 1'b0;
      end else begin
        if (window_load && windows_q != '1) windows_q <= windows_q + 1'b1;
        if (duration != duration_prev_q) duration_moved_q <= 1'b1;
      end
    end
  end

  // Legal state and moves
  a_state_legal :
  assert property (@(posedge clk_i) disable iff (checks_off) state <= SeqRefresh);

  a_state_at_window_edge :
  assert property (@(posedge clk_i) disable iff (checks_off) !window_load |=> $stable(state));

  a_state_move :
  assert property (@(posedge clk_i) disable iff (checks_off) window_load |=> (state == $past(
      state
  ) || state == successor(
      $past(state)
  ) || ($past(
      state
  ) inside {[SeqAgc : SeqExport]} && state == SeqAgc) || ($past(
      state
  ) == SeqData && state inside {[SeqAgc : SeqDfe]})));

  a_idle_waits_for_start :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && state == SeqIdle && !cfg_i.start) |=> state == SeqIdle);

  a_export_waits_for_pcs :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && state == SeqExport && !line_restart) |=> (state == SeqData) == $past(
      afe_seq_data_start_s0_i
  ));

  a_data_follows_lpi :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && state == SeqData) |=> (state == SeqQuiet) == $past(
      afe_seq_lpi_s0_i
  ));

  a_quiet_follows_lpi :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && state == SeqQuiet) |=> (state == SeqRefresh) == !$past(
      afe_seq_lpi_s0_i
  ));

  // Timed phases end at their duration, adaptation phases also on convergence
  a_phase_length :
  assert property (@(posedge clk_i) disable iff (checks_off) (window_load && is_timed(
      state
  ) && !duration_moved_q && duration == duration_prev_q && !line_restart) |=> (state != $past(
      state
  )) == (($past(
      windows_q
  ) + 1'b1 >= $past(
      length
  ) || $past(
      converged
  )) && $past(
      end_allowed
  )));

  // Neither rule ends the DFE phase while the alignment is busy, and only
  // the line-block restart leaves it then
  a_dfe_waits_for_quiet :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && state == SeqDfe && !align_seq_quiet_i && !line_restart) |=>
      state == SeqDfe);

  c_dfe_outlasts_duration :
  cover property (@(posedge clk_i) disable iff (checks_off)
      window_load && state == SeqDfe && !duration_moved_q && windows_q >= length);

  // AGC floor after a restart, whatever the duration does
  a_restart_agc_floor :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && restart_agc && windows_q + 1'b1 < (DurW + 1)'(RestartAgcWindows)) |=>
      state == SeqAgc);

  a_restart_agc_end :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && restart_agc && !line_restart && windows_q + 1'b1 >= length) |=>
      state == SeqEcho);

  // AGC from idle or a retrain keeps its plain duration
  a_plain_agc_end :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && state == SeqAgc && !restart_agc && !line_restart &&
      windows_q + 1'b1 >= plain_length) |=> state == SeqEcho);

  // Export check and restart window
  a_export_check :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && state == SeqDfe && !line_restart) |=> (state == SeqExport) == ($past(
      state
  ) != state && (!$past(
      settled
  ) || $past(
      cfg_i.mse_threshold[ThreshData]
  ) == '0 || $past(
      all_below(mon_seq_mse_i, cfg_i.mse_threshold[ThreshData])
  ))));

  a_restart_window :
  assert property (@(posedge clk_i) disable iff (checks_off) window_load |=>
      seq_all_restart_o == (($past(
      state
  ) == SeqDfe && state == SeqAgc) || $past(
      line_restart
  )));

  // A crossing blocked at the end of the line range restarts the start-up
  // before data and is only held from data on
  a_line_block_restart :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && line_restart) |=> (state == SeqAgc && seq_all_restart_o));


  a_restart_stable :
  assert property (@(posedge clk_i) disable iff (checks_off) !window_load |=> $stable(
      seq_all_restart_o
  ));

  a_restart_count :
  assert property (@(posedge clk_i) disable iff (checks_off) window_load |=>
      seq_csr_restart_count_o == $past(
      seq_csr_restart_count_o
  ) + 16'(seq_all_restart_o && $past(
      seq_csr_restart_count_o
  ) != 16'hFFFF));

  // Retrain leaves data for a start-up phase and is counted
  logic retrain_move;

  assign retrain_move = (state_prev_q == SeqData) && (state inside {[SeqAgc : SeqDfe]});

  a_retrain_count :
  assert property (@(posedge clk_i) disable iff (checks_off) window_load |=>
      seq_csr_retrain_count_o == $past(
      seq_csr_retrain_count_o
  ) + 16'(retrain_move && $past(
      seq_csr_retrain_count_o
  ) != 16'hFFFF));

  a_retrain_needs_alarm :
  assert property (@(posedge clk_i) disable iff (checks_off) retrain_move |->
      seq_csr_mse_alarm_o != '0);

  // No alarm outside data or within the settle time after entering data,
  // where the echo re-converges after a refresh
  a_retrain_settled :
  assert property (@(posedge clk_i) disable iff (checks_off) retrain_move |-> $past(
      cfg_i.alarm_enable
  ) && windows_q >= $past(
      settle
  ));

  a_retrain_target :
  assert property (@(posedge clk_i) disable iff (checks_off) retrain_move |-> (($past(
      cfg_i.retrain_state
  ) inside {[SeqAgc : SeqDfe]}) ? state == seq_state_e'($past(
      cfg_i.retrain_state
  )) : state == SeqEcho));

  // Events are one-cycle pulses right after a window edge
  a_irq_after_edge :
  assert property (@(posedge clk_i) disable iff (checks_off) seq_csr_irq_o != '0 |-> $past(
      window_load
  ));

  a_irq_state_change :
  assert property (@(posedge clk_i) disable iff (checks_off) window_load |=>
      seq_csr_irq_o.state_change == (state != $past(
      state
  )));

  a_irq_restart :
  assert property (@(posedge clk_i) disable iff (checks_off) window_load |=>
      seq_csr_irq_o.restart == seq_all_restart_o);

  a_irq_retrain :
  assert property (@(posedge clk_i) disable iff (checks_off) window_load |=>
      seq_csr_irq_o.retrain == retrain_move && seq_csr_irq_o.mse_alarm == retrain_move);

  a_irq_unused :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !seq_csr_irq_o.clip && !seq_csr_irq_o.impulse && !seq_csr_irq_o.diag_done);

  // Output decodes
  a_low_power_quiet :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (state inside {SeqQuiet, SeqRefresh}) |->
      (seq_all_loop_o == loop_ctrl_t
'{hold: 1'b1, default: 1'b0}
  ));

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    a_group_idle :
    assert property (@(posedge clk_i) disable iff (checks_off)
        (state inside {SeqIdle, SeqAgc, SeqQuiet, SeqRefresh}) |-> !seq_lms_group_o[g].enable);

    a_group_frozen :
    assert property (@(posedge clk_i) disable iff (checks_off)
        cfg_i.group[g].freeze |-> !seq_lms_group_o[g].enable);

    a_group_not_before_start :
    assert property (@(posedge clk_i) disable iff (checks_off)
        (state < cfg_i.group[g].start_state) |-> !seq_lms_group_o[g].enable);
  end

  a_dfe_frozen_in_export :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (state >= SeqExport) |-> !seq_lms_group_o[GrpDfe].enable);

  a_export_ready :
  assert property (@(posedge clk_i) disable iff (checks_off)
      seq_csr_export_ready_o == (state == SeqExport));

  a_tx_mode :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (seq_pcs_tx_mode_o == TxSilence) == (state == SeqIdle) &&
      (seq_pcs_tx_mode_o == TxData) == (state >= SeqData));

  // Frequency acquisition window, from START windows into the echo state.
  // The window count is reloaded a cycle after the state moves, so the
  // check is taken at the window edge.
  a_freq_window :
  assert property (@(posedge clk_i) disable iff (checks_off)
      window_load |-> seq_all_loop_o.freq == (state == SeqEcho && cfg_i.ted_freq_start != '0 &&
      windows_q >= (DurW + 1)'(cfg_i.ted_freq_start)));

  a_outputs_at_window_edge :
  assert property (@(posedge clk_i) disable iff (checks_off) !tb_i.win_edge |=> ($stable(
      seq_lms_group_o
  ) && $stable(
      seq_all_loop_o
  ) && $stable(
      seq_pcs_tx_mode_o
  )));

endmodule
