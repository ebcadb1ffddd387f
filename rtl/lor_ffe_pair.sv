// FFE of one pair on six three-slot Booth lanes
//
// The 16 taps fall into three slot classes (taps 0-4, 5-9 and 10-15), and in
// slot s every lane multiplies one tap of class s by its delay-line sample. We
// keep the partial products in carry-save form through the three slots and
// resolve y(n) in slot 1 of the next window, so the rounded soft value is
// loaded at the window edge two windows after the input. After a backward
// realignment the delay line closes the skipped symbol behind the main tap.
// An alignment move shifts the adapted registers by one tap at a window edge,
// and a return after a failed move by -1 restores the taps that move dropped.
module lor_ffe_pair
  import lor_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // The lanes work in every cycle, so the run flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  timebase_t                                tb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     cfg_ffe_ref_pair_i,
    input  logic                                     ted_ffe_backward_i,
    input  logic                                     align_ffe_apply_i,
    input  logic                                     align_ffe_later_i,
    input  logic                                     align_ffe_undo_i,
    input  logic      [      FfeInW-1:0]             rxf_ffe_x_s6_i,
    output logic      [       SoftW-1:0]             ffe_all_soft_s8_o,
    output logic      [FfeLineDepth-1:0][FfeInW-1:0] ffe_lms_xline_s6_o,
    output logic      [ FfeLmsLanes-1:0][ CoefW-1:0] ffe_lms_coef_o,
    input  logic      [ FfeLmsLanes-1:0][ CoefW-1:0] lms_ffe_coef_i,
    input  logic      [ FfeLmsLanes-1:0]             lms_ffe_wen_i,
    output logic      [        FfeW-1:0]             ffe_align_pre_o,
    output logic      [        FfeW-1:0]             ffe_align_post_o
);

  localparam int unsigned TapW = $clog2(FfeTaps);
  localparam int unsigned Class1Base = FfeClass0Taps;
  localparam int unsigned Class2Base = FfeClass0Taps + FfeClass1Taps;
  localparam int unsigned EchoClass0 = ec_class_size(0);
  localparam int unsigned EchoClass1 = ec_class_size(1);
  localparam int unsigned EchoClass2 = ec_class_size(2);
  localparam logic [FfeRegW-1:0] MainTapReg = FfeRegW'(FfeMainValue) << GuardW;
  localparam int unsigned RoundedW = FfeSumW - SoftShift;

  if (FfeMainTap < 1 || FfeMainTap >= FfeTaps - 1 || FfePreTap != FfeMainTap - 1) begin : g_main_tap_check
    $error("FfeMainTap must lie in 1 to FfeTaps - 2, with FfePreTap right before it");
  end

  typedef struct packed {
    logic hit;
    logic [TapW-1:0] tap;
  } lane_tap_t;

  // Tap handled by update lane `lane` in a given phase and slot
  function automatic lane_tap_t lane_tap(int unsigned lane, logic [PhaseW-1:0] phase,
                                         logic [SlotW-1:0] slot);
    lane_tap_t   result;
    int unsigned position;
    int unsigned echo_size;
    int unsigned base;
    position = SymsPerRound * (FfeLmsBase + lane) + int'(phase);
    unique case (slot)
      2'd0: begin
        echo_size = EchoClass0;
        base = 0;
      end
      2'd1: begin
        echo_size = EchoClass1;
        base = Class1Base;
      end
      default: begin
        echo_size = EchoClass2;
        base = Class2Base;
      end
    endcase
    result.hit = position >= echo_size;
    result.tap = TapW'(base + position - echo_size);
    return result;
  endfunction

  // Backward realignment, delayed to the edge that moves the first word of
  // the new alignment to the main tap
  localparam int unsigned GapDelay = RealignFfeDelay - 1;
  localparam int unsigned GapAges = FfeLineDepth - FfeMainTap - 1;

  logic [GapDelay-2:0] gap_q;
  logic [ GapAges-1:0] gap_close_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (tb_i.win_edge) begin
      gap_q <= {gap_q[GapDelay-3:0], ted_ffe_backward_i};
    end
  end

  // Every line age behind the main tap keeps its own copy of the last stage.
  // Synthesis would otherwise merge the equal flags of the four pairs into one
  // flop that drives every line mux without a buffer.
  for (genvar g = 0; g < GapAges; g++) begin : g_gap_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gap_close_q[g] <= 1'b0;
      end else if (tb_i.win_edge) begin
        gap_close_q[g] <= gap_q[GapDelay-2];
      end
    end
  end

  // Delay line. Closing the gap puts a zero behind the main tap and moves the
  // older ages on by two.
  logic [FfeLineDepth-1:1][FfeInW-1:0] line_q;
  logic [FfeLineDepth-1:1][FfeInW-1:0] line_next;

  always_comb begin
    line_next = {line_q[FfeLineDepth-2:1], rxf_ffe_x_s6_i};
    if (gap_close_q[0]) begin
      line_next[FfeMainTap+1] = '0;
    end
    for (int unsigned a = FfeMainTap + 2; a < FfeLineDepth; a++) begin
      if (gap_close_q[a-FfeMainTap-1]) begin
        line_next[a] = line_q[a-2];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else if (tb_i.win_edge) begin
      line_q <= line_next;
    end
  end

  assign ffe_lms_xline_s6_o = {line_q, rxf_ffe_x_s6_i};

  // Update port decode
  lane_tap_t [FfeLmsLanes-1:0] read_tap;
  lane_tap_t [FfeLmsLanes-1:0] write_tap;
  // Writes to the main tap are decoded but dropped, because it has no register
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FfeTaps-1:0] coef_wen;
  logic [FfeTaps-1:0][FfeRegW-1:0] coef_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FfeTaps-1:0][FfeRegW-1:0] coef;
  logic [FfeTaps-1:0][FfeRegW-1:0] coef_written;

  // The write goes to the tap read one window earlier
  logic [PhaseW-1:0] write_phase;

  assign write_phase = tb_i.phase - PhaseW'(1);

  always_comb begin
    coef_wen   = '0;
    coef_wdata = '0;
    for (int unsigned i = 0; i < FfeLmsLanes; i++) begin
      read_tap[i] = lane_tap(i, tb_i.phase, tb_i.slot);
      write_tap[i] = lane_tap(i, write_phase, tb_i.slot);
      ffe_lms_coef_o[i] = '0;
      if (read_tap[i].hit) begin
        ffe_lms_coef_o[i] = {
          {(CoefW - FfeRegW) {coef[read_tap[i].tap][FfeRegW-1]}}, coef[read_tap[i].tap]
        };
      end
      if (write_tap[i].hit && lms_ffe_wen_i[i]) begin
        coef_wen[write_tap[i].tap]   = 1'b1;
        coef_wdata[write_tap[i].tap] = lms_ffe_coef_i[i][FfeRegW-1:0];
      end
    end
  end

  // Coefficient registers
  logic move;
  logic move_earlier;
  logic select_later;
  logic select_return;

  assign move = align_ffe_apply_i && tb_i.win_edge;
  assign move_earlier = move && !align_ffe_later_i;
  assign select_later = align_ffe_later_i && !align_ffe_undo_i;
  assign select_return = align_ffe_later_i && align_ffe_undo_i;

  // A move takes every register from its neighbour after the write-back that
  // lands at the same edge, so coef_written is the set the move starts from.
  for (genvar k = 0; k < FfeTaps; k++) begin : g_tap
    if (k == FfeMainTap) begin : g_main
      assign coef[k] = MainTapReg;
      assign coef_written[k] = MainTapReg;
    end else begin : g_adapt
      logic [FfeRegW-1:0] coef_q;
      logic [FfeRegW-1:0] coef_moved;
      logic pinned;

      // The reference pair's precursor is cleared while pinned and also masked
      // on the read side, because the clear takes a cycle after REF_PAIR moves.
      assign pinned = (k == FfePreTap) && cfg_ffe_ref_pair_i;

      // One tap later keeps the filter whole, so the old main value lands in
      // tap M + 1. One tap earlier clears the precursors and drops tap M + 1,
      // and we keep what it drops for a return, which puts it back.
      if (k < FfeMainTap || k == FfeMainTap + 1) begin : g_saved
        logic [FfeRegW-1:0] saved_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            saved_q <= '0;
          end else if (move_earlier) begin
            saved_q <= coef_written[k];
          end
        end

        if (k == 0) begin : g_first
          assign coef_moved = select_return ? saved_q : '0;
        end else if (k < FfeMainTap) begin : g_pre
          assign coef_moved = select_later ? coef_written[k-1] : select_return ? saved_q : '0;
        end else begin : g_first_post
          assign coef_moved = select_later ? coef_written[k-1] :
              select_return ? saved_q : coef_written[k+1];
        end
      end else if (k < FfeTaps - 1) begin : g_post
        assign coef_moved = align_ffe_later_i ? coef_written[k-1] : coef_written[k+1];
      end else begin : g_last
        assign coef_moved = align_ffe_later_i ? coef_written[k-1] : '0;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          coef_q <= '0;
        end else if (pinned || move || coef_wen[k]) begin
          if (pinned) begin
            coef_q <= '0;
          end else if (move) begin
            coef_q <= coef_moved;
          end else begin
            coef_q <= coef_wdata[k];
          end
        end
      end

      assign coef[k] = pinned ? '0 : coef_q;
      assign coef_written[k] = pinned ? '0 : coef_wen[k] ? coef_wdata[k] : coef_q;
    end
  end

  assign ffe_align_pre_o  = coef[FfePreTap][FfeRegW-1:GuardW];
  assign ffe_align_post_o = coef[FfeMainTap+1][FfeRegW-1:GuardW];

  // Lane operands for this slot
  logic [FfeLanes-1:0][  FfeW-1:0] lane_coef;
  logic [FfeLanes-1:0][FfeInW-1:0] lane_x;

  always_comb begin
    int unsigned base;
    int unsigned size;
    unique case (tb_i.slot)
      2'd0: begin
        base = 0;
        size = FfeClass0Taps;
      end
      2'd1: begin
        base = Class1Base;
        size = FfeClass1Taps;
      end
      default: begin
        base = Class2Base;
        size = FfeClass2Taps;
      end
    endcase
    for (int unsigned l = 0; l < FfeLanes; l++) begin
      lane_coef[l] = '0;
      lane_x[l] = ffe_lms_xline_s6_o[base+l];
      if (l < size) begin
        lane_coef[l] = coef[base+l][FfeRegW-1:GuardW];
      end
    end
  end

  // Lanes and window sum
  // The FFE keeps no product of its own
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FfeLanes-1:0][FfeSumW-1:0] prod_sum_q;
  logic [FfeLanes-1:0][FfeSumW-1:0] prod_carry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FfeSumW-1:0] acc_sum_q;
  logic [FfeSumW-1:0] acc_carry_q;
  logic first_class;

  lor_booth_lanes #(
      .Lanes(FfeLanes),
      .AW(FfeW),
      .BW(FfeInW),
      .SumW(FfeSumW)
  ) u_lanes (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slot_i(tb_i.slot),
      .a_i(lane_coef),
      .b_i(lane_x),
      .prod_sum_o(prod_sum_q),
      .prod_carry_o(prod_carry_q),
      .acc_sum_o(acc_sum_q),
      .acc_carry_o(acc_carry_q)
  );

  assign first_class = tb_i.slot == SlotW'(1);

  // Resolve, round and saturate
  logic signed [FfeSumW-1:0] y_q;
  logic signed [RoundedW-1:0] rounded;
  logic [SoftW-1:0] soft_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_q <= '0;
    end else if (first_class) begin
      y_q <= acc_sum_q + acc_carry_q;
    end
  end

  assign rounded = RoundedW'((y_q + (FfeSumW'(1) << (SoftShift - 1))) >>> SoftShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_q <= '0;
    end else if (tb_i.win_edge) begin
      if (rounded > RoundedW'(smax(SoftW))) begin
        soft_q <= SoftW'(smax(SoftW));
      end else if (rounded < RoundedW'(smin(SoftW))) begin
        soft_q <= SoftW'(smin(SoftW));
      end else begin
        soft_q <= SoftW'(rounded);
      end
    end
  end

  assign ffe_all_soft_s8_o = soft_q;

endmodule
