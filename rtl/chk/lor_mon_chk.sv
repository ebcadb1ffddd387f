// Monitor checker
// The reset both disables the assertions and clears the flops asynchronously
// verilator lint_off SYNCASYNCNET
module lor_mon_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    input loop_ctrl_t seq_mon_loop_i,
    input slicer_out_t [NumPairs-1:0] slc_mon_out_s9_i,
    input logic slc_mon_realign_block_i,
    input logic [NumPairs-1:0] slc_mon_align_block_i,
    input logic [NumPairs-1:0][31:0] mon_csr_mse_o,
    input logic [NumPairs-1:0][ClipCountW-1:0] mon_csr_impulse_count_o,
    input logic [NumPairs-1:0][SnrW-1:0] mon_csr_snr_o,
    input irq_events_t mon_csr_irq_o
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

  localparam longint AccMax = (longint'(1) <<< MseAccW) - 1;
  localparam longint MseMax = (longint'(1) <<< 32) - 1;
  localparam longint CountMax = (longint'(1) <<< ClipCountW) - 1;

  logic window_load;

  assign window_load = tb_i.win_edge & tb_i.run;

  // SNR from the log formula in real arithmetic
  function automatic longint snr_of(longint mse);
    longint exponent;
    longint index;
    longint value;
    if (mse == 0) return 65535;
    exponent = 0;
    for (int b = 0; b < 32; b++) if (mse >= (longint'(1) <<< b)) exponent = longint'(b);
    index = ((mse * 64) >>> exponent) - 64;
    value = longint'($rtoi(2560.0 * $log10(64.0 * 64.0 * 85.0) + 0.5)) -
        longint'($rtoi(2560.0 * $log10(2.0) * real'(exponent) + 0.5)) -
        longint'($rtoi(2560.0 * $log10(1.0 + real'(index) / 64.0) + 0.5));
    return (value < 0) ? 0 : value;
  endfunction

  logic [NumPairs-1:0] impulse_seen;

  // Reference sums kept in plain integer arithmetic. The expected counts are
  // flops loaded at the same edge as the unit's own, and both are compared in
  // every cycle.
  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    longint acc_q;
    longint acc_d;
    longint mse_expected;
    longint count_d;
    longint err;
    longint count_q;
    logic   update;

    assign update = seq_mon_loop_i.mse & slc_mon_out_s9_i[p].valid & !slc_mon_realign_block_i &
        !slc_mon_align_block_i[p];

    always_comb begin
      err   = longint'($signed(slc_mon_out_s9_i[p].err));
      acc_d = acc_q - (acc_q >> cfg_i.mse_shift) + err * err;
      if (acc_d > AccMax) acc_d = AccMax;
      if (!update) acc_d = acc_q;
      mse_expected = acc_q >> cfg_i.mse_shift;
      if (mse_expected > MseMax) mse_expected = MseMax;
      count_d = count_q;
      if (update && slc_mon_out_s9_i[p].impulse && count_q != CountMax) count_d = count_q + 1;
    end

    longint snr_q;

    assign impulse_seen[p] = update && slc_mon_out_s9_i[p].impulse;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_q   <= 0;
        count_q <= 0;
        snr_q   <= 65535;
      end else if (window_load) begin
        acc_q   <= acc_d;
        count_q <= count_d;
        snr_q   <= snr_of(mse_expected);
      end
    end

    a_snr_value :
    assert property (@(posedge clk_i) disable iff (checks_off) longint'(mon_csr_snr_o[p]) == snr_q);

    a_mse_value :
    assert property (@(posedge clk_i) disable iff (checks_off) longint'(mon_csr_mse_o[p]) == mse_expected);

    a_impulse_count :
    assert property (@(posedge clk_i) disable iff (checks_off)
        longint'(mon_csr_impulse_count_o[p]) == count_q);
  end

  // Impulse event in the cycle after the edge
  a_irq_impulse :
  assert property (@(posedge clk_i) disable iff (checks_off) mon_csr_irq_o.impulse == $past(
      window_load && impulse_seen != '0
  ));

  a_irq_unused :
  assert property (@(posedge clk_i) disable iff (checks_off)
      mon_csr_irq_o.export_ready == 1'b0 && mon_csr_irq_o.data_mode == 1'b0 &&
      mon_csr_irq_o.clip == 1'b0 && mon_csr_irq_o.state_change == 1'b0 &&
      mon_csr_irq_o.mse_alarm == 1'b0 && mon_csr_irq_o.retrain == 1'b0 &&
      mon_csr_irq_o.restart == 1'b0);

endmodule
