// FFE invariants, bound into every pair equalizer
module lor_ffe_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input logic cfg_ffe_ref_pair_i,
    input logic gap_close_i,
    input logic align_ffe_apply_i,
    input logic align_ffe_later_i,
    input logic align_ffe_undo_i,
    input logic [FfeTaps-1:0] coef_wen,
    input logic [FfeTaps-1:0][FfeRegW-1:0] coef_wdata,
    input logic [FfeLineDepth-1:0][FfeInW-1:0] ffe_lms_xline_s6_o,
    input logic [FfeTaps-1:0][FfeRegW-1:0] coef,
    input logic [FfeSumW-1:0] y_q,
    input logic [SoftW-1:0] ffe_all_soft_s8_o
);

  localparam int unsigned Class1Base = FfeClass0Taps;
  localparam int unsigned Class2Base = FfeClass0Taps + FfeClass1Taps;

  function automatic longint signed soft_of(longint signed y);
    longint signed value;
    value = (y + (1 << (SoftShift - 1))) >>> SoftShift;
    if (value > smax(SoftW)) return smax(SoftW);
    if (value < smin(SoftW)) return smin(SoftW);
    return value;
  endfunction

  // Checks start once a reset has been seen, so the unknown contents before
  // the first reset do not count
  logic checks_off;

  lor_chk_reset_seen u_reset_seen (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_reset_o(checks_off)
  );

  // Fixed and pinned taps
  assert property (@(posedge clk_i) disable iff (checks_off)
                   signed'(coef[FfeMainTap]) == (FfeRegW'(FfeMainValue) <<< GuardW));

  assert property (@(posedge clk_i) disable iff (checks_off)
                   cfg_ffe_ref_pair_i |-> coef[FfePreTap] == '0);

  // Alignment move
  // Every adapted register takes its neighbour after the write-back of the
  // same edge. The main tap keeps its value and no precursor survives a move
  // one tap earlier. A return gives back the precursors and tap M + 1 as they
  // stood at the last move one tap earlier.
  localparam logic [FfeRegW-1:0] MainTapReg = FfeRegW'(FfeMainValue) << GuardW;

  logic [FfeTaps-1:0][FfeRegW-1:0] written;
  logic [FfeTaps-1:0][FfeRegW-1:0] moved;
  logic [FfeTaps-1:0][FfeRegW-1:0] saved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saved <= '0;
    end else if (tb_i.win_edge && align_ffe_apply_i && !align_ffe_later_i) begin
      saved <= written;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < FfeTaps; k++) begin
      written[k] = coef_wen[k] ? coef_wdata[k] : coef[k];
      if (k == FfeMainTap) written[k] = MainTapReg;
      if (k == FfePreTap && cfg_ffe_ref_pair_i) written[k] = '0;
    end
    for (int unsigned k = 0; k < FfeTaps; k++) begin
      if (align_ffe_later_i && align_ffe_undo_i) begin
        moved[k] = (k < FfeMainTap || k == FfeMainTap + 1) ? saved[k] : written[k-1];
      end else if (align_ffe_later_i) begin
        moved[k] = (k == 0) ? '0 : written[k-1];
      end else begin
        moved[k] = (k < FfeMainTap || k == FfeTaps - 1) ? '0 : written[k+1];
      end
      if (k == FfeMainTap) moved[k] = MainTapReg;
    end
  end

  assert property (@(posedge clk_i) disable iff (checks_off) !tb_i.win_edge |=> $stable(
      align_ffe_apply_i
  ) && $stable(
      align_ffe_later_i
  ) && $stable(
      align_ffe_undo_i
  ));

  for (genvar k = 0; k < FfeTaps; k++) begin : g_move
    if (k != FfePreTap) begin : g_check
      assert property (@(posedge clk_i) disable iff (checks_off)
                       tb_i.win_edge && align_ffe_apply_i |=> coef[k] == $past(
          moved[k]
      ));
    end else begin : g_check_pre
      assert property (@(posedge clk_i) disable iff (checks_off)
                       tb_i.win_edge && align_ffe_apply_i && !cfg_ffe_ref_pair_i |=>
                           cfg_ffe_ref_pair_i || coef[k] == $past(
          moved[k]
      ));
    end

    // Outside a move a register changes only by its own write-back
    if (k != FfeMainTap && k != FfePreTap) begin : g_hold
      assert property (@(posedge clk_i) disable iff (checks_off)
                       !(tb_i.win_edge && align_ffe_apply_i) && !coef_wen[k] |=> $stable(
          coef[k]
      ));
    end else if (k == FfePreTap) begin : g_hold_pre
      assert property (@(posedge clk_i) disable iff (checks_off)
                       !(tb_i.win_edge && align_ffe_apply_i) && !coef_wen[k] &&
                       !cfg_ffe_ref_pair_i |=> cfg_ffe_ref_pair_i || $stable(
          coef[k]
      ));
    end
  end

  // Delay line moves one age per window, and two behind the main tap where
  // it closes a gap
  for (genvar a = 1; a < FfeLineDepth; a++) begin : g_age
    if (a <= FfeMainTap) begin : g_ahead
      assert property (@(posedge clk_i) disable iff (checks_off)
                       tb_i.win_edge |=> ffe_lms_xline_s6_o[a] == $past(
          ffe_lms_xline_s6_o[a-1]
      ));
    end else begin : g_behind
      assert property (@(posedge clk_i) disable iff (checks_off)
                       tb_i.win_edge && !gap_close_i |=> ffe_lms_xline_s6_o[a] == $past(
          ffe_lms_xline_s6_o[a-1]
      ));

      if (a == FfeMainTap + 1) begin : g_gap
        assert property (@(posedge clk_i) disable iff (checks_off)
                         tb_i.win_edge && gap_close_i |=> ffe_lms_xline_s6_o[a] == '0);
      end else begin : g_older
        assert property (@(posedge clk_i) disable iff (checks_off)
                         tb_i.win_edge && gap_close_i |=> ffe_lms_xline_s6_o[a] == $past(
            ffe_lms_xline_s6_o[a-2]
        ));
      end
    end
  end

  // The gap closes on an edge only
  assert property (@(posedge clk_i) disable iff (checks_off) !tb_i.win_edge |=> $stable(
      gap_close_i
  ));

  // Exact convolution with the coefficients each lane sees in its own slot,
  // summed without any width limit
  longint signed class_sum;
  longint signed window_sum_q;
  longint signed exact_y_q;

  always_comb begin
    int unsigned first;
    int unsigned last;
    unique case (tb_i.slot)
      2'd0: begin
        first = 0;
        last  = Class1Base;
      end
      2'd1: begin
        first = Class1Base;
        last  = Class2Base;
      end
      default: begin
        first = Class2Base;
        last  = FfeTaps;
      end
    endcase
    class_sum = 0;
    for (int unsigned k = first; k < last; k++) begin
      class_sum += longint'(signed'(coef[k][FfeRegW-1:GuardW])) *
          longint'(signed'(ffe_lms_xline_s6_o[k]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_sum_q <= 0;
      exact_y_q <= 0;
    end else begin
      unique case (tb_i.slot)
        2'd0: window_sum_q <= class_sum;
        2'd1: window_sum_q <= window_sum_q + class_sum;
        default: exact_y_q <= window_sum_q + class_sum;
      endcase
    end
  end

  // y of the previous window is resolved in slot 1 and checked in slot 2
  assert property (@(posedge clk_i) disable iff (checks_off)
                   tb_i.slot == SlotW'(2) |-> longint'(signed'(y_q)) == exact_y_q);

  assert property (@(posedge clk_i) disable iff (checks_off) (exact_y_q <= smax(
      FfeSumW
  )) && (exact_y_q >= smin(
      FfeSumW
  )));

  assert property (@(posedge clk_i) disable iff (checks_off)
                   tb_i.win_edge |=> longint'(signed'(ffe_all_soft_s8_o)) ==
                   soft_of(
      longint'(signed'($past(y_q)))
  ));

endmodule
