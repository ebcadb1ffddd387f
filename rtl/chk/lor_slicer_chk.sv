// Slicer invariants, bound into every pair slicer
// The reset both disables the assertions and clears the flops asynchronously
// verilator lint_off SYNCASYNCNET
module lor_slicer_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SlotW-1:0] tb_slot_i,
    input logic tb_win_edge_i,
    input slicer_out_t slc_all_out_s9_o,
    input logic [DfeTaps-1:0] slc_lms_dec_hist_s9_o,
    input logic [DfeTaps-1:0][DfeW-1:0] dfe_slc_tap_i,
    input logic [DfeTaps-2:0][SoftW-1:0] x_hist_q,
    input logic [SoftW-1:0] data_unreduced_q,
    input logic [SoftW-1:0] rebuilt
);

  localparam int signed Level = Pam2Level;
  localparam int signed Step = Pam16Step;
  localparam int unsigned StableCycles = 2 * SlotsPerSym;

  // Checks start once a reset has been seen, so the unknown contents before
  // the first reset do not count
  logic reset_seen_q;
  logic checks_off;

  initial reset_seen_q = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
  end

  assign checks_off = !rst_ni || !reset_seen_q;

  slicer_out_t out;
  int signed   soft_out;
  int signed   err;
  int signed   dec;
  int signed   unreduced;
  int signed   rebuilt_value;

  assign out = slc_all_out_s9_o;
  assign soft_out = int'(signed'(out.soft_value));
  assign err = int'(signed'(out.err));
  assign dec = int'(signed'(out.dec));
  assign unreduced = int'(signed'(out.unreduced));
  assign rebuilt_value = int'(signed'(out.rebuilt));

  // Results change only at window edges
  assert property (@(posedge clk_i) disable iff (checks_off) !tb_win_edge_i |=> $stable(out));

  assert property (@(posedge clk_i) disable iff (checks_off) out.valid |=> out.valid);

  assert property (@(posedge clk_i) disable iff (checks_off) out.qualify |-> out.valid && !out.impulse);

  assert property (@(posedge clk_i) disable iff (checks_off) !out.erasure);

  // Fields agree with the mode their decision implies
  assert property (@(posedge clk_i) disable iff (checks_off)
                   (dec == 0) |-> (err == soft_out) && (unreduced == 0) && (rebuilt_value == 0) &&
                   !out.impulse && !out.sign);

  assert property (@(posedge clk_i) disable iff (checks_off)
                   (dec == 8 || dec == -8) |->
                   (unreduced == (out.sign ? -Level : Level)) && (rebuilt_value == unreduced) &&
                   (dec == (out.sign ? -8 : 8)));

  assert property (@(posedge clk_i) disable iff (checks_off)
                   dec[0] |-> (soft_out >= -1024) && (soft_out < 1024) && (err == soft_out - Step * dec) &&
                   (err >= -Step) && (err < Step) && (((unreduced - Step * dec) % 2048) == 0) &&
                   !out.sign);

  // Decision history shifts by one, holds or is set to +1
  assert property (@(posedge clk_i) disable iff (checks_off) tb_win_edge_i |=> $stable(
      slc_lms_dec_hist_s9_o
  ) || (slc_lms_dec_hist_s9_o == '0) || (slc_lms_dec_hist_s9_o[DfeTaps-1:1] == $past(
      slc_lms_dec_hist_s9_o[DfeTaps-2:0]
  )));

  // Rebuild against the exact sum whenever the taps have been still for two
  // windows. In slot 2 of the slicing window of index n, entry j of the
  // history is x(n-1-j), and x(n-24) is kept here.
  int unsigned still_cycles;
  logic [DfeTaps-1:0][DfeW-1:0] tap_last_q;
  logic [SoftW-1:0] x_oldest_q;
  longint signed exact_sum;
  longint signed exact_x;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      still_cycles <= 0;
      tap_last_q   <= '0;
      x_oldest_q   <= '0;
    end else begin
      tap_last_q <= dfe_slc_tap_i;
      if (dfe_slc_tap_i != tap_last_q) begin
        still_cycles <= 0;
      end else if (still_cycles < StableCycles) begin
        still_cycles <= still_cycles + 1;
      end
      if (tb_win_edge_i) begin
        x_oldest_q <= x_hist_q[DfeTaps-2];
      end
    end
  end

  always_comb begin
    exact_sum = longint'(signed'(dfe_slc_tap_i[DfeTaps-1])) * longint'(signed'(x_oldest_q));
    for (int k = 1; k < DfeTaps; k++) begin
      exact_sum += longint'(signed'(dfe_slc_tap_i[k-1])) * longint'(signed'(x_hist_q[k-1]));
    end
    exact_x = longint'(signed'(data_unreduced_q)) -
        ((exact_sum + (1 << (RebuildShift - 1))) >>> RebuildShift);
    if (exact_x > smax(SoftW)) exact_x = smax(SoftW);
    if (exact_x < smin(SoftW)) exact_x = smin(SoftW);
  end

  assert property (@(posedge clk_i) disable iff (checks_off)
                   (tb_slot_i == SlotW'(2)) && (still_cycles >= StableCycles - 1) &&
                   (dfe_slc_tap_i == tap_last_q) |->
                   longint'(signed'(rebuilt)) == exact_x);

endmodule
