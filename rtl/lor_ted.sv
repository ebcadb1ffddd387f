// Timing loop
//
// We run the detector on the reference pair only. It correlates the previous
// slicer error with the sign of the current symbol against a programmable
// first-precursor target, so the postcursor ISI that the DFE removes never
// enters it. A proportional and integral loop feeds a 28-bit phase accumulator
// whose bits 23 to 14 go to the AFE, and a detector value from window T moves
// the phase held in window T + 1.
module lor_ted
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The round phase, most configuration fields and most slicer fields are not used here
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    input loop_ctrl_t seq_ted_loop_i,
    input slicer_out_t [NumPairs-1:0] slc_ted_out_s9_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic seq_ted_restart_i,
    input logic [NumPairs-1:0] slc_ted_qualify_i,
    output logic [PhaseCodeW-1:0] ted_afe_phase_o
);

  // Target weight and error weight of the detector
  localparam int unsigned TargetShift = 7;
  localparam int unsigned ErrShift = 9;

  logic window_load;
  logic detect_load;
  logic step_load;

  assign window_load = tb_i.win_edge & tb_i.run;
  assign detect_load = tb_i.run & (tb_i.slot == 2'd0);
  assign step_load   = tb_i.run & (tb_i.slot == 2'd1);

  // Reference pair and the previous error of every pair. All four are kept so
  // that a change of REF_PAIR pairs the new symbol with the new pair's error.
  logic [PairIdxW-1:0] ref_pair;
  logic [NumPairs-1:0][ErrW-1:0] err_prev_q;
  logic signed [ErrW-1:0] err_prev;
  logic symbol_negative;

  assign ref_pair = cfg_i.ref_pair;
  assign err_prev = err_prev_q[ref_pair];
  assign symbol_negative = slc_ted_out_s9_i[ref_pair].rebuilt[SoftW-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_prev_q <= '0;
    end else if (window_load) begin
      for (int p = 0; p < NumPairs; p++) begin
        err_prev_q[p] <= slc_ted_out_s9_i[p].err;
      end
    end
  end

  // Detector
  logic signed [TedW-1:0] target;
  logic signed [TedW-1:0] err_term;
  logic signed [TedW-1:0] ted_q;

  assign target   = TedW'({cfg_i.ted_target, TargetShift'(0)});
  assign err_term = TedW'(err_prev) <<< ErrShift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ted_q <= '0;
    end else if (detect_load) begin
      ted_q <= symbol_negative ? target + err_term : target - err_term;
    end
  end

  // Loop steps. The gain shifts sit in slot 1 to keep the loop update at the
  // window edge down to one add and the saturation.
  logic signed [TedIntW-1:0] integ_step_q;
  logic [PhaseAccW-1:0] prop_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_step_q <= '0;
      prop_step_q  <= '0;
    end else if (step_load) begin
      integ_step_q <= TedIntW'(ted_q) >>> cfg_i.ted_ki_shift;
      prop_step_q  <= PhaseAccW'(ted_q >>> cfg_i.ted_kp_shift);
    end
  end

  // Loop filter
  logic signed [TedIntW-1:0] integ_q;
  logic [PhaseAccW-1:0] phase_q;
  logic signed [TedIntW:0] integ_sum;
  logic signed [TedIntW-1:0] integ_d;
  logic signed [PhaseAccW-1:0] freq_step;
  logic [PhaseAccW-1:0] phase_d;
  logic loop_update;

  assign integ_sum = {integ_q[TedIntW-1], integ_q} + {integ_step_q[TedIntW-1], integ_step_q};

  // Integrator saturation
  always_comb begin
    if (integ_sum[TedIntW] != integ_sum[TedIntW-1]) begin
      integ_d = integ_sum[TedIntW] ? TedIntW'(smin(TedIntW)) : TedIntW'(smax(TedIntW));
    end else begin
      integ_d = integ_sum[TedIntW-1:0];
    end
  end

  // The phase wraps modulo 2^28 on purpose. Its top four bits count whole
  // symbols.
  assign freq_step = PhaseAccW'(integ_q >>> TedFreqShift);
  assign phase_d = phase_q + prop_step_q + freq_step;

  assign loop_update = window_load & seq_ted_loop_i.ted & slc_ted_qualify_i[ref_pair];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      phase_q <= '0;
    end else if (window_load && seq_ted_restart_i) begin
      integ_q <= '0;
      phase_q <= '0;
    end else if (loop_update) begin
      integ_q <= integ_d;
      phase_q <= phase_d;
    end
  end

  assign ted_afe_phase_o = phase_q[PhaseCodeLsb+:PhaseCodeW];

endmodule
