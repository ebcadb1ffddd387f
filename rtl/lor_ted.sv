// Mueller-Muller timing loop
//
// We run the detector on the reference pair only and feed a proportional and
// integral loop into a 28-bit phase accumulator, whose bits 23 to 14 go to the
// AFE. The two detector products are formed in slot 0, subtracted and scaled
// in slot 1 and added into the loop state at the window edge, so a detector
// value from window T moves the phase held in window T + 1.
module lor_ted
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The round phase and most configuration fields are not used here
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    input loop_ctrl_t seq_ted_loop_i,
    input slicer_out_t [NumPairs-1:0] slc_ted_out_s9_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NumPairs-1:0][SoftW-1:0] ffe_ted_soft_s8_i,
    input logic [NumPairs-1:0] slc_ted_qualify_i,
    output logic [PhaseCodeW-1:0] ted_afe_phase_o
);

  logic window_load;
  logic product_load;
  logic detect_load;

  assign window_load  = tb_i.win_edge & tb_i.run;
  assign product_load = tb_i.run & (tb_i.slot == 2'd0);
  assign detect_load  = tb_i.run & (tb_i.slot == 2'd1);

  // Symbol history per pair
  logic [NumPairs-1:0][SoftW-1:0] soft_s9;
  logic [NumPairs-1:0][SoftW-1:0] soft_s10;
  logic [NumPairs-1:0][SoftW-1:0] rebuilt_s10;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_s9 <= '0;
      soft_s10 <= '0;
      rebuilt_s10 <= '0;
    end else if (window_load) begin
      soft_s9  <= ffe_ted_soft_s8_i;
      soft_s10 <= soft_s9;
      for (int p = 0; p < NumPairs; p++) begin
        rebuilt_s10[p] <= slc_ted_out_s9_i[p].rebuilt;
      end
    end
  end

  // Reference pair
  logic [PairIdxW-1:0] ref_pair;
  logic signed [SoftW-1:0] soft_now;
  logic signed [SoftW-1:0] soft_old;
  logic signed [SoftW-1:0] rebuilt_now;
  logic signed [SoftW-1:0] rebuilt_old;

  assign ref_pair = cfg_i.ref_pair;
  assign soft_now = soft_s9[ref_pair];
  assign soft_old = soft_s10[ref_pair];
  assign rebuilt_now = slc_ted_out_s9_i[ref_pair].rebuilt;
  assign rebuilt_old = rebuilt_s10[ref_pair];

  // Detector products
  logic [TedW-1:0] lead_sum;
  logic [TedW-1:0] lead_carry;
  logic [TedW-1:0] lag_sum;
  logic [TedW-1:0] lag_carry;

  lor_booth_mul #(
      .AW(SoftW),
      .BW(SoftW)
  ) u_lead_mul (
      .a_i(soft_now),
      .b_i(rebuilt_old),
      .sum_o(lead_sum),
      .carry_o(lead_carry)
  );

  lor_booth_mul #(
      .AW(SoftW),
      .BW(SoftW)
  ) u_lag_mul (
      .a_i(soft_old),
      .b_i(rebuilt_now),
      .sum_o(lag_sum),
      .carry_o(lag_carry)
  );

  logic [TedW-1:0] lead_sum_q;
  logic [TedW-1:0] lead_carry_q;
  logic [TedW-1:0] lag_sum_q;
  logic [TedW-1:0] lag_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_sum_q <= '0;
      lead_carry_q <= '0;
      lag_sum_q <= '0;
      lag_carry_q <= '0;
    end else if (product_load) begin
      lead_sum_q <= lead_sum;
      lead_carry_q <= lead_carry;
      lag_sum_q <= lag_sum;
      lag_carry_q <= lag_carry;
    end
  end

  // Detector output and loop steps. The difference of two 14 x 14 products
  // always fits in 28 bits, so the modulo sum of the carry-save rows is exact.
  // The gain shifts sit behind the add in this cycle to keep the loop update
  // at the window edge down to one add and the saturation.
  logic signed [TedW-1:0] ted;
  logic signed [TedIntW-1:0] integ_step_q;
  logic [PhaseAccW-1:0] prop_step_q;

  assign ted = lead_sum_q + lead_carry_q - lag_sum_q - lag_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_step_q <= '0;
      prop_step_q  <= '0;
    end else if (detect_load) begin
      integ_step_q <= TedIntW'(ted) >>> cfg_i.ted_ki_shift;
      prop_step_q  <= PhaseAccW'(ted >>> cfg_i.ted_kp_shift);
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
    end else if (loop_update) begin
      integ_q <= integ_d;
      phase_q <= phase_d;
    end
  end

  assign ted_afe_phase_o = phase_q[PhaseCodeLsb+:PhaseCodeW];

endmodule
