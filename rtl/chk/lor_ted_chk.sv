// Timing loop checker
// The reset both disables the assertions and clears the flops asynchronously
// verilator lint_off SYNCASYNCNET
module lor_ted_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    input loop_ctrl_t seq_ted_loop_i,
    input logic seq_ted_restart_i,
    input slicer_out_t [NumPairs-1:0] slc_ted_out_s9_i,
    input logic [NumPairs-1:0] slc_ted_qualify_i,
    input logic [PhaseCodeW-1:0] ted_afe_phase_o,
    input logic signed [TedIntW-1:0] integ_step_q,
    input logic [PhaseAccW-1:0] prop_step_q,
    input logic signed [TedIntW-1:0] integ_q,
    input logic [PhaseAccW-1:0] phase_q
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

  logic window_load;

  assign window_load = tb_i.win_edge & tb_i.run;

  // Previous error of every pair, kept apart from the design
  longint err_prev_q[NumPairs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPairs; p++) err_prev_q[p] <= 0;
    end else if (window_load) begin
      for (int p = 0; p < NumPairs; p++) begin
        err_prev_q[p] <= longint'($signed(slc_ted_out_s9_i[p].err));
      end
    end
  end

  // Expected detector and loop state in plain integer arithmetic. The loop
  // state is a flop of its own, compared with the unit in every cycle.
  longint ted_expected;
  longint integ_wide;
  longint integ_next;
  longint phase_next;
  longint integ_model_q;
  longint phase_model_q;
  int unsigned ref_pair;
  logic loop_update;

  always_comb begin
    ref_pair = int'(cfg_i.ref_pair);
    ted_expected = longint'(cfg_i.ted_target) * 128 -
        ($signed(slc_ted_out_s9_i[ref_pair].rebuilt) < 0 ? -512 : 512) * err_prev_q[ref_pair];
    integ_wide = integ_model_q + (ted_expected >>> cfg_i.ted_ki_shift);
    integ_next = (integ_wide > smax(TedIntW)) ?
        smax(TedIntW) : (integ_wide < smin(TedIntW)) ? smin(TedIntW) : integ_wide;
    phase_next = (phase_model_q + (ted_expected >>> cfg_i.ted_kp_shift) +
        (integ_model_q >>> TedFreqShift)) & ((longint'(1) <<< PhaseAccW) - 1);
  end

  assign loop_update = window_load && seq_ted_loop_i.ted && slc_ted_qualify_i[ref_pair];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_model_q <= 0;
      phase_model_q <= 0;
    end else if (window_load && seq_ted_restart_i) begin
      integ_model_q <= 0;
      phase_model_q <= 0;
    end else if (loop_update) begin
      integ_model_q <= integ_next;
      phase_model_q <= phase_next;
    end
  end

  a_loop_steps :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (tb_i.run && tb_i.slot == 2'd2) |->
      (longint'(integ_step_q) == (ted_expected >>> cfg_i.ted_ki_shift) &&
      longint'(prop_step_q) == ((ted_expected >>> cfg_i.ted_kp_shift) & ((longint'(1) <<< PhaseAccW) - 1))));

  a_loop_state :
  assert property (@(posedge clk_i) disable iff (checks_off)
      longint'(integ_q) == integ_model_q && longint'(phase_q) == phase_model_q);

  a_phase_code :
  assert property (@(posedge clk_i) disable iff (checks_off)
      ted_afe_phase_o == phase_q[PhaseCodeLsb+:PhaseCodeW]);

  a_phase_at_window_edge :
  assert property (@(posedge clk_i) disable iff (checks_off) !tb_i.win_edge |=> $stable(
      ted_afe_phase_o
  ));

endmodule
