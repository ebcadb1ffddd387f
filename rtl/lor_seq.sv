// Start-up sequencer
//
// The sequencer walks the start-up order from idle through AGC, the canceller
// and equalizer phases and export to data, and follows the PCS low-power
// requests through quiet and refresh. State and phase counter move only at a
// window edge, so every output is a decode of the state and the configuration
// held in the current window.
module lor_seq
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the window edge, the start bit, durations and schedule are used
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic afe_seq_lpi_s0_i,
    input logic afe_seq_data_start_s0_i,
    output seq_state_e seq_all_state_o,
    output group_ctrl_t [NumGroups-1:0] seq_lms_group_o,
    output loop_ctrl_t seq_all_loop_o,
    output logic seq_csr_export_ready_o,
    output logic [1:0] seq_pcs_tx_mode_o
);

  localparam int unsigned DurW = 20;

  seq_state_e state_q;
  seq_state_e state_d;
  logic [DurW-1:0] count_q;
  logic [DurW-1:0] count_d;
  logic [DurW-1:0] duration;
  logic [DurW:0] count_inc;
  logic timed;
  logic phase_done;
  logic window_load;

  assign window_load = tb_i.win_edge & tb_i.run;

  // Timed phases
  always_comb begin
    timed = 1'b1;
    unique case (state_q)
      SeqAgc: duration = cfg_i.dur_agc;
      SeqEcho: duration = cfg_i.dur_echo;
      SeqFfe: duration = cfg_i.dur_ffe;
      SeqNext: duration = cfg_i.dur_next;
      SeqDfe: duration = cfg_i.dur_dfe;
      SeqRefresh: duration = cfg_i.dur_refresh;
      default: begin
        duration = '0;
        timed = 1'b0;
      end
    endcase
  end

  // A duration of 0 ends the phase after one window, like a duration of 1.
  // The compare is >= so that a duration shortened under a running phase
  // still ends it at the next window edge.
  assign count_inc  = {1'b0, count_q} + 1'b1;
  assign phase_done = count_inc >= {1'b0, duration};

  // Next state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SeqIdle: if (cfg_i.start) state_d = SeqAgc;
      SeqAgc: if (phase_done) state_d = SeqEcho;
      SeqEcho: if (phase_done) state_d = SeqFfe;
      SeqFfe: if (phase_done) state_d = SeqNext;
      SeqNext: if (phase_done) state_d = SeqDfe;
      SeqDfe: if (phase_done) state_d = SeqExport;
      SeqExport: if (afe_seq_data_start_s0_i) state_d = SeqData;
      SeqData: if (afe_seq_lpi_s0_i) state_d = SeqQuiet;
      SeqQuiet: if (!afe_seq_lpi_s0_i) state_d = SeqRefresh;
      SeqRefresh: if (phase_done) state_d = SeqData;
      default: state_d = SeqIdle;
    endcase
  end

  always_comb begin
    if (state_d != state_q || !timed) begin
      count_d = '0;
    end else begin
      count_d = count_inc[DurW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SeqIdle;
      count_q <= '0;
    end else if (window_load) begin
      state_q <= state_d;
      count_q <= count_d;
    end
  end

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

  // Loop enables
  always_comb begin
    seq_all_loop_o.agc  = (state_q == SeqAgc);
    seq_all_loop_o.gain = adapting && (state_q >= cfg_i.start_gain);
    seq_all_loop_o.blw  = adapting && (state_q >= cfg_i.start_blw);
    seq_all_loop_o.ted  = adapting && (state_q >= cfg_i.start_ted);
    seq_all_loop_o.mse  = (state_q >= SeqAgc) && (state_q <= SeqData);
    seq_all_loop_o.hold = low_power;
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
