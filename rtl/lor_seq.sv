// Start-up sequencer
//
// The sequencer walks the start-up order from idle through AGC, the adaptation
// phases and export to data, and follows the PCS low-power requests through
// quiet and refresh. An adaptation phase ends at its duration or once every
// pair's MSE is below its threshold, and the DFE phase also waits for a window
// in which the symbol alignment is quiet. A failed export check or a timing-loop
// crossing blocked at the end of the line range before data restarts the
// start-up from AGC, and in data a persistent MSE alarm starts a retrain. The
// MSE compares are registered in slot 1 and the state moves at the window edge.
module lor_seq
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the time base, the start bit, durations, schedule, alarm and acquisition
    // fields are used
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic afe_seq_lpi_s0_i,
    input logic afe_seq_data_start_s0_i,
    input logic [NumPairs-1:0][31:0] mon_seq_mse_i,
    input logic ted_seq_line_block_i,
    input logic align_seq_quiet_i,
    output seq_state_e seq_all_state_o,
    output group_ctrl_t [NumGroups-1:0] seq_lms_group_o,
    output loop_ctrl_t seq_all_loop_o,
    output logic seq_all_restart_o,
    output logic seq_csr_export_ready_o,
    output logic [1:0] seq_pcs_tx_mode_o,
    output logic [NumPairs-1:0] seq_csr_mse_alarm_o,
    output logic [15:0] seq_csr_restart_count_o,
    output logic [15:0] seq_csr_retrain_count_o,
    output irq_events_t seq_csr_irq_o
);

  localparam int unsigned DurW = 20;
  localparam int unsigned CountW = 16;
  localparam int unsigned HoldoffW = 16;
  localparam int unsigned MseW = 32;
  // Settle time 2^(MSE_SHIFT + 2) needs at most 18 bits
  localparam int unsigned SettleW = 18;

  logic window_load;
  logic compare_load;

  assign window_load  = tb_i.win_edge & tb_i.run;
  assign compare_load = tb_i.run & (tb_i.slot == 2'd1);

  seq_state_e state_q;
  seq_state_e state_d;
  logic [DurW-1:0] count_q;
  logic [DurW-1:0] count_d;
  logic [DurW:0] count_inc;

  assign count_inc = {1'b0, count_q} + 1'b1;

  // An AGC state begun by a restart lasts at least RestartAgcWindows, so the
  // echo phase never reads an update taken across the line walk back.
  logic restart_agc_q;
  logic restart_agc_d;
  logic [DurW-1:0] agc_duration;

  assign agc_duration = (restart_agc_q && cfg_i.dur_agc < DurW'(RestartAgcWindows)) ?
      DurW'(RestartAgcWindows) : cfg_i.dur_agc;

  // Duration and threshold of the current phase
  logic [DurW-1:0] duration;
  logic [MseW-1:0] threshold;
  logic timed;
  logic adaptive;

  always_comb begin
    timed = 1'b1;
    adaptive = 1'b1;
    threshold = '0;
    unique case (state_q)
      SeqAgc: begin
        duration = agc_duration;
        adaptive = 1'b0;
      end
      SeqEcho: begin
        duration  = cfg_i.dur_echo;
        threshold = cfg_i.mse_threshold[ThreshEcho];
      end
      SeqFfe: begin
        duration  = cfg_i.dur_ffe;
        threshold = cfg_i.mse_threshold[ThreshFfe];
      end
      SeqNext: begin
        duration  = cfg_i.dur_next;
        threshold = cfg_i.mse_threshold[ThreshNext];
      end
      SeqDfe: begin
        duration  = cfg_i.dur_dfe;
        threshold = cfg_i.mse_threshold[ThreshDfe];
      end
      SeqRefresh: begin
        duration = cfg_i.dur_refresh;
        adaptive = 1'b0;
      end
      default: begin
        duration = '0;
        timed = 1'b0;
        adaptive = 1'b0;
      end
    endcase
  end

  // MSE compares, registered in slot 1
  logic [SettleW-1:0] settle_length;
  logic settled;
  logic settled_q;
  logic converged_q;
  logic export_ok_q;
  logic [NumPairs-1:0] over_q;
  logic [NumPairs-1:0] below_phase;
  logic [NumPairs-1:0] below_data;
  logic [NumPairs-1:0] over_alarm;

  assign settle_length = SettleW'(1) << (5'(cfg_i.mse_shift) + 5'd2);
  assign settled = count_inc >= (DurW + 1)'(settle_length);

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      below_phase[p] = mon_seq_mse_i[p] < threshold;
      below_data[p]  = mon_seq_mse_i[p] < cfg_i.mse_threshold[ThreshData];
      over_alarm[p]  = mon_seq_mse_i[p] > cfg_i.alarm_threshold;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
      converged_q <= 1'b0;
      export_ok_q <= 1'b0;
      over_q <= '0;
    end else if (compare_load) begin
      settled_q <= settled;
      converged_q <= (threshold != '0) && (&below_phase);
      // A DFE phase shorter than the settle time exports unchecked
      export_ok_q <= !settled || (cfg_i.mse_threshold[ThreshData] == '0) || (&below_data);
      over_q <= over_alarm;
    end
  end

  // Phase end
  logic duration_done;
  logic early_done;
  logic phase_done;

  assign duration_done = count_inc >= {1'b0, duration};
  assign early_done = adaptive && settled_q && converged_q;
  assign phase_done = timed && (duration_done || early_done);

  // The DFE phase also waits for a quiet symbol alignment, so export starts
  // on the final alignment and DFE taps
  logic dfe_done;

  assign dfe_done = phase_done && align_seq_quiet_i;

  // MSE alarm timers
  logic armed;
  logic [HoldoffW:0] holdoff;
  logic [NumPairs-1:0] fire;
  logic [NumPairs-1:0][CountW-1:0] alarm_count_q;

  assign armed   = cfg_i.alarm_enable && (state_q == SeqData) && settled_q;
  assign holdoff = (cfg_i.alarm_holdoff == '0) ? (HoldoffW + 1)'(1) : {1'b0, cfg_i.alarm_holdoff};

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      fire[p] = armed && over_q[p] && ({1'b0, alarm_count_q[p]} + 1'b1 >= holdoff);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alarm_count_q <= '0;
    end else if (window_load) begin
      for (int p = 0; p < NumPairs; p++) begin
        if (!(armed && over_q[p])) begin
          alarm_count_q[p] <= '0;
        end else if (alarm_count_q[p] != '1) begin
          alarm_count_q[p] <= alarm_count_q[p] + 1'b1;
        end
      end
    end
  end

  // Retrain target. Values outside AGC to DFE fall back to the echo phase.
  seq_state_e retrain_state;

  always_comb begin
    if (cfg_i.retrain_state >= SeqAgc && cfg_i.retrain_state <= SeqDfe) begin
      retrain_state = seq_state_e'(cfg_i.retrain_state);
    end else begin
      retrain_state = SeqEcho;
    end
  end

  // Next state
  logic restart;
  logic retrain;

  always_comb begin
    state_d = state_q;
    restart = 1'b0;
    retrain = 1'b0;
    unique case (state_q)
      SeqIdle: if (cfg_i.start) state_d = SeqAgc;
      SeqAgc: if (phase_done) state_d = SeqEcho;
      SeqEcho: if (phase_done) state_d = SeqFfe;
      SeqFfe: if (phase_done) state_d = SeqNext;
      SeqNext: if (phase_done) state_d = SeqDfe;
      SeqDfe: begin
        if (dfe_done && export_ok_q) begin
          state_d = SeqExport;
        end else if (dfe_done) begin
          state_d = SeqAgc;
          restart = 1'b1;
        end
      end
      SeqExport: if (afe_seq_data_start_s0_i) state_d = SeqData;
      SeqData: begin
        if (afe_seq_lpi_s0_i) begin
          state_d = SeqQuiet;
        end else if (|fire) begin
          state_d = retrain_state;
          retrain = 1'b1;
        end
      end
      SeqQuiet: if (!afe_seq_lpi_s0_i) state_d = SeqRefresh;
      SeqRefresh: if (phase_done) state_d = SeqData;
      default: state_d = SeqIdle;
    endcase

    // A blocked crossing before data overrides every other move. The block
    // is decided in slot 1 of the same window, so it is ready for this edge.
    if (ted_seq_line_block_i && state_q >= SeqAgc && state_q <= SeqExport) begin
      state_d = SeqAgc;
      restart = 1'b1;
    end
  end

  always_comb begin
    if (state_d != state_q || restart) begin
      count_d = '0;
    end else if (count_inc[DurW]) begin
      count_d = count_q;
    end else begin
      count_d = count_inc[DurW-1:0];
    end
  end

  assign restart_agc_d = restart || (restart_agc_q && state_d == SeqAgc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SeqIdle;
      count_q <= '0;
      restart_agc_q <= 1'b0;
    end else if (window_load) begin
      state_q <= state_d;
      count_q <= count_d;
      restart_agc_q <= restart_agc_d;
    end
  end

  // Restart window, counters and alarm status
  logic restart_q;
  logic [NumPairs-1:0] mse_alarm_q;
  logic [15:0] restart_count_q;
  logic [15:0] retrain_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
      mse_alarm_q <= '0;
      restart_count_q <= '0;
      retrain_count_q <= '0;
    end else if (window_load) begin
      restart_q <= restart;
      if (retrain) mse_alarm_q <= fire;
      if (restart && restart_count_q != '1) restart_count_q <= restart_count_q + 1'b1;
      if (retrain && retrain_count_q != '1) retrain_count_q <= retrain_count_q + 1'b1;
    end
  end

  assign seq_all_restart_o = restart_q;
  assign seq_csr_mse_alarm_o = mse_alarm_q;
  assign seq_csr_restart_count_o = restart_count_q;
  assign seq_csr_retrain_count_o = retrain_count_q;

  // Interrupt events, high in the slot-0 cycle after the edge
  irq_events_t irq_d;
  irq_events_t irq_q;

  always_comb begin
    irq_d = '0;
    irq_d.export_ready = (state_d == SeqExport) && (state_q != SeqExport);
    irq_d.data_mode = (state_d == SeqData) && (state_q == SeqExport);
    irq_d.state_change = state_d != state_q;
    irq_d.mse_alarm = retrain;
    irq_d.retrain = retrain;
    irq_d.restart = restart;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= '0;
    end else begin
      irq_q <= window_load ? irq_d : '0;
    end
  end

  assign seq_csr_irq_o = irq_q;

  // State decodes
  logic adapting;
  logic low_power;

  assign adapting  = (state_q >= SeqEcho) && (state_q <= SeqData);
  assign low_power = (state_q == SeqQuiet) || (state_q == SeqRefresh);

  // Step-size schedule
  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      seq_lms_group_o[g].enable = adapting && (state_q >= cfg_i.group[g].start_state) &&
          !cfg_i.group[g].freeze && !(g == int'(GrpDfe) && state_q >= SeqExport);
      seq_lms_group_o[g].mu = (state_q == cfg_i.group[g].start_state) ?
          cfg_i.group[g].mu_acquire : cfg_i.group[g].mu_track;
      seq_lms_group_o[g].leak = cfg_i.group[g].leak;
    end
  end

  // Frequency acquisition window, from START windows into the echo state
  logic freq_window;

  assign freq_window = (state_q == SeqEcho) && (cfg_i.ted_freq_start != '0) &&
      (count_q >= DurW'(cfg_i.ted_freq_start));

  // Loop enables
  always_comb begin
    seq_all_loop_o.agc  = (state_q == SeqAgc);
    seq_all_loop_o.gain = adapting && (state_q >= cfg_i.start_gain);
    seq_all_loop_o.blw  = adapting && (state_q >= cfg_i.start_blw);
    seq_all_loop_o.ted  = adapting && (state_q >= cfg_i.start_ted);
    seq_all_loop_o.mse  = (state_q >= SeqAgc) && (state_q <= SeqData);
    seq_all_loop_o.hold = low_power;
    seq_all_loop_o.freq = freq_window;
  end

  // State, export status and transmit mode
  assign seq_all_state_o = state_q;
  assign seq_csr_export_ready_o = (state_q == SeqExport);

  always_comb begin
    if (state_q == SeqIdle) begin
      seq_pcs_tx_mode_o = TxSilence;
    end else if (state_q <= SeqExport) begin
      seq_pcs_tx_mode_o = TxTraining;
    end else begin
      seq_pcs_tx_mode_o = TxData;
    end
  end

endmodule
