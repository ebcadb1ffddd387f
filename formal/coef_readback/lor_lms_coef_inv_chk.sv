// Invariants that tie the coefficient window to its checker
//
// The readback proof closes by induction only when every state that an access
// keeps for many cycles is tied to the checker's own record of it. We check
// that both sides are busy together, that the window's stage matches the
// checker's age, that the decoded lane, round cycle, write word and carrying
// event are the checker's tap, and that a waiting access meets its slot within
// the bound. The alignment blocks are assumed to have the shape lor_align
// gives them.
module lor_lms_coef_inv_chk
  import lor_pkg::*;
  import lor_lms_slot_pkg::*;
#(
    parameter int unsigned Copies = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,
    input logic win_edge_i,
    input logic [PhaseW-1:0] phase_i,
    input logic [SlotW-1:0] slot_i,
    input logic realign_valid_i,
    input logic [RealignShiftDelay-1:1] lms_realign_i,
    input logic [NumPairs-1:0] align_block_i,
    input logic [NumPairs-1:0] lms_move_block_i,
    input logic [NumPairs-1:0] lms_move_rise_i,
    input logic [Copies-1:0][CoefW-1:0] window_coef_i,

    // Window state
    input logic window_busy_i,
    input logic raw_valid_i,
    input logic raw_write_i,
    input logic decode_err_i,
    input logic [$clog2(LmsLanes)-1:0] decode_lane_i,
    input logic [RoundW-1:0] decode_round_i,
    input logic [CoefW-1:0] decode_coef_i,
    input logic decode_canceller_i,
    input logic [PairIdxW-1:0] decode_pair_i,
    input logic decoded_i,
    input logic window_write_i,
    input logic [$clog2(LmsLanes)-1:0] lane_i,
    input logic [RoundW-1:0] round_i,
    input logic [CoefW-1:0] write_coef_i,
    input logic canceller_i,
    input logic [PairIdxW-1:0] pair_i,
    input logic [LmsLanes-1:0] lane_select_i,
    input logic pending_i,
    input logic read_s1_i,
    input logic write_s1_i,
    input logic write_s2_i,
    input logic done_i,
    input logic err_i,

    // Checker state
    input logic chk_busy_i,
    input logic chk_write_i,
    input logic [4:0] chk_age_i,
    input logic chk_seen_i,
    input logic [4:0] chk_slot_age_i,
    input logic chk_carried_i,
    input logic chk_mapped_i,
    input logic [2:0] chk_kind_i,
    input logic [3:0] chk_owner_i,
    input logic [7:0] chk_tap_i,
    input logic [4:0] chk_port_lane_i,
    input logic [RoundW-1:0] chk_round_i,
    input logic [CoefW-1:0] chk_written_i,
    input logic [RealignShiftDelay-1:1] chk_realign_i,
    input logic [NumPairs-1:0][1:0] chk_move_window_i
);

`ifndef FORMAL
  logic in_reset;

  lor_chk_reset_seen u_reset_seen (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_reset_o(in_reset)
  );
`endif

  localparam int unsigned LaneW = $clog2(LmsLanes);
  localparam int unsigned RoundLen = SlotsPerSym * SymsPerRound;
  localparam int unsigned ShiftLast = RealignShiftDelay - 1;
  localparam int unsigned HoldFirst = RealignShiftDelay - RealignBlockBefore;
  localparam int unsigned SinceW = 5;
  localparam logic [SinceW-1:0] SinceMax = '1;
  localparam logic [4:0] FirstSlot = 5'd3;
  localparam int unsigned HoldCycles = SlotsPerSym * RealignBlockBefore;

  // Kind codes of the checker's target
  localparam logic [2:0] KindNone = 3'd0;
  localparam logic [2:0] KindEcho = 3'd1;
  localparam logic [2:0] KindNext = 3'd2;
  localparam logic [2:0] KindFfe = 3'd3;
  localparam logic [2:0] KindDfe = 3'd4;

  // Windows since the last realignment
  logic sample;
  logic [SinceW-1:0] since_q;

  assign sample = run_i && win_edge_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= SinceMax;
    end else if (sample) begin
      if (realign_valid_i) begin
        since_q <= '0;
      end else if (since_q != SinceMax) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  // lor_ted holds the follower for CrossHold windows after every crossing
  logic spacing_ok;

  assign spacing_ok = !(sample && realign_valid_i) || 32'(since_q) >= CrossHold;

  // Alignment blocks, counted from the window after the last rise. A block
  // lasts AlignBlockWindows windows, and the pair's next one can rise a window
  // after it ends. move_age is 0 in T_d + 1 and 1 in T_d + 2.
  localparam int unsigned BlockLast = AlignBlockWindows - 1;

  logic [NumPairs-1:0][SinceW-1:0] move_since_q;
  logic [NumPairs-1:0][SinceW-1:0] move_age;
  logic [NumPairs-1:0] block_cycle_q;
  logic edge_last_q;
  logic block_ok;

  always_comb begin
    for (int unsigned p = 0; p < NumPairs; p++) begin
      move_age[p] = (align_block_i[p] && 32'(move_since_q[p]) > AlignBlockWindows) ? '0 :
          move_since_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_since_q <= {NumPairs{SinceMax}};
    end else if (sample) begin
      for (int unsigned p = 0; p < NumPairs; p++) begin
        move_since_q[p] <= (move_age[p] == SinceMax) ? SinceMax : move_age[p] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_cycle_q <= '0;
      edge_last_q   <= 1'b0;
    end else begin
      block_cycle_q <= align_block_i;
      edge_last_q   <= sample;
    end
  end

  always_comb begin
    block_ok = edge_last_q || align_block_i == block_cycle_q;
    block_ok &= run_i || align_block_i == '0;
    for (int unsigned p = 0; p < NumPairs; p++) begin
      if (32'(move_since_q[p]) <= BlockLast) begin
        block_ok &= align_block_i[p];
      end else if (32'(move_since_q[p]) == AlignBlockWindows) begin
        block_ok &= !align_block_i[p];
      end
    end
  end

  // Block history in the engine and the checker
  logic move_same;

  always_comb begin
    move_same = 1'b1;
    for (int unsigned p = 0; p < NumPairs; p++) begin
      move_same &= move_since_q[p] != '0;
      move_same &= lms_move_block_i[p] == (32'(move_since_q[p]) <= AlignBlockWindows);
      move_same &= lms_move_rise_i[p] == (move_since_q[p] == SinceW'(1));
      move_same &= chk_move_window_i[p] == ((32'(move_since_q[p]) > AlignBlockWindows) ? 2'd0 :
          (move_since_q[p] >= SinceW'(3)) ? 2'd3 : 2'(move_since_q[p]));
    end
  end

  // Lane of the checker's target in the window's numbering
  logic [LaneW-1:0] target_lane;

  always_comb begin
    unique case (chk_kind_i)
      KindEcho: target_lane = LaneW'(LmsLanesPerPair * chk_owner_i + chk_port_lane_i);
      KindNext:
      target_lane = LaneW'(PairLmsLanes + LmsLanesPerNext * chk_owner_i + chk_port_lane_i);
      KindFfe: target_lane = LaneW'(LmsLanesPerPair * chk_owner_i + FfeLmsBase + chk_port_lane_i);
      KindDfe: target_lane = LaneW'(LmsMulLanes + chk_port_lane_i);
      default: target_lane = '0;
    endcase
  end

  // Event that carries a write of the target
  logic target_canceller;
  logic [PairIdxW-1:0] target_pair;

  assign target_canceller = chk_kind_i == KindEcho || chk_kind_i == KindNext;
  assign target_pair = chk_owner_i[PairIdxW-1:0];

  // Target within its block
  logic target_valid;

  always_comb begin
    unique case (chk_kind_i)
      KindNone: target_valid = 1'b1;
      KindEcho: target_valid = 32'(chk_owner_i) < NumPairs && 32'(chk_tap_i) < EcTaps;
      KindNext: target_valid = 32'(chk_owner_i) < NumNext && 32'(chk_tap_i) < NextTaps;
      KindFfe: target_valid = 32'(chk_owner_i) < NumPairs && 32'(chk_tap_i) < FfeTaps;
      KindDfe:
      target_valid = 32'(chk_owner_i) < NumPairs && chk_tap_i != '0 && 32'(chk_tap_i) <= DfeTaps;
      default: target_valid = 1'b0;
    endcase
    target_valid |= !chk_busy_i;
  end

  // Cycles to the tap's next round cycle, and the place in the hold
  logic [RoundW-1:0] round_pos;
  logic [RoundW-1:0] distance;
  logic [RoundW:0] distance_raw;
  int unsigned hold_cycle;
  logic hold_known;

  assign round_pos = RoundW'(SlotsPerSym * phase_i + slot_i);
  assign distance_raw = {1'b0, chk_round_i} - {1'b0, round_pos};
  assign distance = distance_raw[RoundW] ? RoundW'(distance_raw + (RoundW + 1)'(RoundLen)) :
      distance_raw[RoundW-1:0];

  // Cycles since the first hold window of the event that concerns the target
  always_comb begin
    if (target_canceller) begin
      hold_known = 32'(since_q) >= HoldFirst - 1 && since_q != SinceMax;
      hold_cycle = SlotsPerSym * (32'(since_q) - (HoldFirst - 1)) + 32'(slot_i);
    end else begin
      hold_known = move_age[target_pair] != SinceMax;
      hold_cycle = SlotsPerSym * 32'(move_age[target_pair]) + 32'(slot_i);
    end
  end

  // Realignment history
  logic realign_same;
  logic realign_since;

  assign realign_same = lms_realign_i == chk_realign_i;

  always_comb begin
    realign_since = 1'b1;
    for (int unsigned i = 1; i <= ShiftLast; i++) begin
      realign_since &= lms_realign_i[i] == (32'(since_q) == i - 1);
    end
  end

  // Window stage against the checker's age
  logic busy_same;
  logic raw_stage;
  logic decoded_stage;
  logic pending_stage;
  logic read_stage;
  logic write_stage;
  logic done_stage;
  logic seen_stage;

  assign busy_same = window_busy_i == chk_busy_i;
  assign raw_stage = !raw_valid_i || (chk_busy_i && chk_age_i == 5'd1);
  assign decoded_stage = !decoded_i || (chk_busy_i && chk_mapped_i && chk_age_i == 5'd2);
  assign pending_stage = !pending_i ||
      (chk_busy_i && chk_mapped_i && !chk_seen_i && run_i && chk_age_i >= FirstSlot);
  assign read_stage = !read_s1_i ||
      (chk_busy_i && chk_seen_i && !chk_write_i && chk_age_i == chk_slot_age_i + 5'd1);
  assign write_stage = (!write_s1_i ||
      (chk_busy_i && chk_seen_i && chk_write_i && chk_age_i == chk_slot_age_i + 5'd1)) &&
      (!write_s2_i || (chk_busy_i && chk_seen_i && chk_write_i &&
                       chk_age_i == chk_slot_age_i + 5'd2));
  assign done_stage = !(done_i && chk_busy_i) ||
      (err_i ? !chk_mapped_i && chk_age_i == 5'd2 :
       chk_mapped_i && chk_seen_i &&
       chk_age_i == chk_slot_age_i + (chk_write_i ? 5'd3 : 5'd2));
  assign seen_stage = !(chk_busy_i && chk_seen_i) || read_s1_i || write_s1_i || write_s2_i ||
      done_i;

  // Decoded request against the checker's target
  logic in_flight;
  logic raw_decode;
  logic decoded_same;
  logic select_same;
  logic copies_same;

  assign in_flight = decoded_i || pending_i || read_s1_i || write_s1_i || write_s2_i;
  assign raw_decode = !raw_valid_i || (decode_err_i == !chk_mapped_i &&
      (decode_err_i || (decode_lane_i == target_lane && decode_round_i == chk_round_i &&
                        decode_coef_i == chk_written_i && raw_write_i == chk_write_i &&
                        decode_canceller_i == target_canceller &&
                        (target_canceller || decode_pair_i == target_pair))));
  assign decoded_same = !in_flight || (lane_i == target_lane && round_i == chk_round_i &&
      write_coef_i == chk_written_i && window_write_i == chk_write_i &&
      canceller_i == target_canceller && (target_canceller || pair_i == target_pair));
  assign select_same = !(in_flight && !decoded_i) || lane_select_i == LmsLanes'(1) << lane_i;

  always_comb begin
    copies_same = 1'b1;
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      copies_same &= window_coef_i[copy] == write_coef_i;
    end
    copies_same |= !(pending_i || write_s1_i || write_s2_i);
  end

  // A waiting access meets its slot within one round, or two once carried.
  // A carry happens in the hold of the event that concerns the tap, which
  // lasts six cycles, so the cycles since the hold started bound the cycles
  // since the carry from both sides.
  logic wait_bound;
  logic carry_once;
  logic carry_clear;

  assign wait_bound = !pending_i ||
      32'(chk_age_i) - 32'(FirstSlot) + 32'(distance) < (chk_carried_i ? 2 : 1) * RoundLen;
  assign carry_once = !(chk_busy_i && chk_carried_i) || (chk_write_i && hold_known &&
      hold_cycle <= 32'(chk_age_i) - 32'(FirstSlot) + HoldCycles - 1);
  assign carry_clear = !(pending_i && chk_carried_i) || 32'(distance) + hold_cycle >= RoundLen;

`ifdef FORMAL
  always @(*) begin
    if (rst_ni) begin
      assume (spacing_ok);
      assume (block_ok);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (target_valid);
      assert (realign_same);
      assert (realign_since);
      assert (move_same);
      assert (busy_same);
      assert (raw_stage);
      assert (decoded_stage);
      assert (pending_stage);
      assert (read_stage);
      assert (write_stage);
      assert (done_stage);
      assert (seen_stage);
      assert (raw_decode);
      assert (decoded_same);
      assert (select_same);
      assert (copies_same);
      assert (wait_bound);
      assert (carry_once);
      assert (carry_clear);
    end
  end

  // Every kind of ending is reachable
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (done_i && chk_busy_i && chk_mapped_i && !chk_write_i);
      cover (done_i && chk_busy_i && chk_mapped_i && chk_write_i && !chk_carried_i);
      cover (done_i && chk_busy_i && chk_carried_i && target_canceller);
      cover (done_i && chk_busy_i && chk_carried_i && !target_canceller);
      cover (done_i && chk_busy_i && !chk_mapped_i);
    end
  end
`else
  // verilog_format: off
  m_realign_spacing :
  assume property (@(posedge clk_i) disable iff (in_reset) spacing_ok);

  m_block_shape :
  assume property (@(posedge clk_i) disable iff (in_reset) block_ok);

  a_target_valid :
  assert property (@(posedge clk_i) disable iff (in_reset) target_valid);

  a_realign_same :
  assert property (@(posedge clk_i) disable iff (in_reset) realign_same);

  a_realign_since :
  assert property (@(posedge clk_i) disable iff (in_reset) realign_since);

  a_move_same :
  assert property (@(posedge clk_i) disable iff (in_reset) move_same);

  a_busy_same :
  assert property (@(posedge clk_i) disable iff (in_reset) busy_same);

  a_raw_stage :
  assert property (@(posedge clk_i) disable iff (in_reset) raw_stage);

  a_decoded_stage :
  assert property (@(posedge clk_i) disable iff (in_reset) decoded_stage);

  a_pending_stage :
  assert property (@(posedge clk_i) disable iff (in_reset) pending_stage);

  a_read_stage :
  assert property (@(posedge clk_i) disable iff (in_reset) read_stage);

  a_write_stage :
  assert property (@(posedge clk_i) disable iff (in_reset) write_stage);

  a_done_stage :
  assert property (@(posedge clk_i) disable iff (in_reset) done_stage);

  a_seen_stage :
  assert property (@(posedge clk_i) disable iff (in_reset) seen_stage);

  a_raw_decode :
  assert property (@(posedge clk_i) disable iff (in_reset) raw_decode);

  a_decoded_same :
  assert property (@(posedge clk_i) disable iff (in_reset) decoded_same);

  a_select_same :
  assert property (@(posedge clk_i) disable iff (in_reset) select_same);

  a_copies_same :
  assert property (@(posedge clk_i) disable iff (in_reset) copies_same);

  a_wait_bound :
  assert property (@(posedge clk_i) disable iff (in_reset) wait_bound);

  a_carry_once :
  assert property (@(posedge clk_i) disable iff (in_reset) carry_once);

  a_carry_clear :
  assert property (@(posedge clk_i) disable iff (in_reset) carry_clear);

  c_read_done :
  cover property (@(posedge clk_i) disable iff (in_reset)
      done_i && chk_busy_i && chk_mapped_i && !chk_write_i);

  c_write_done :
  cover property (@(posedge clk_i) disable iff (in_reset)
      done_i && chk_busy_i && chk_mapped_i && chk_write_i && !chk_carried_i);

  c_line_carried_write_done :
  cover property (@(posedge clk_i) disable iff (in_reset)
      done_i && chk_busy_i && chk_carried_i && target_canceller);

  c_move_carried_write_done :
  cover property (@(posedge clk_i) disable iff (in_reset)
      done_i && chk_busy_i && chk_carried_i && !target_canceller);

  c_error_done :
  cover property (@(posedge clk_i) disable iff (in_reset) done_i && chk_busy_i && !chk_mapped_i);
  // verilog_format: on
`endif

endmodule
