// Per-pair symbol alignment
//
// Every pair other than the reference pair watches the stated value of its
// FFE first precursor, and once the reference loop has settled and the pair's
// MSE is under 2^LEVEL, a precursor that stays past the MINUS or PLUS level
// for 2^DWELL windows of the FFE or NEXT state moves the pair by one symbol.
// We send the move two windows after the decision, so that the FFE, the DFE
// and the alignment status change at the same edge, and hold the pair's
// qualify low for 29 windows from the decision. A pair moved by -1 that slides
// back (DFE tap 1 under the training level less an eighth) or stalls (MSE
// still high once the first 512 windows of gain following are over) returns
// the same way with undo set, and gets one retry once its MSE is under 2^12,
// up to the end of the DFE state, before a second return ends its check until
// a restart. ALIGN_DONE and the quiet flag to the sequencer wait until no move
// or return is decided or in flight and no pair follows the gain.
module lor_align
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Only run, the window edge and the slot are used
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t tb_i,
    // Only the role, the reference pair and ALIGN_CTRL are used
    input csr_cfg_t cfg_i,
    // Only the timing loop enable is used
    input loop_ctrl_t seq_align_loop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_state_e seq_align_state_i,
    input logic seq_align_restart_i,
    input logic ted_align_acquired_i,
    input logic ted_align_freq_locked_i,
    input logic [NumPairs-1:0][FfeW-1:0] ffe_align_pre_i,
    input logic [NumPairs-1:0][FfeW-1:0] ffe_align_post_i,
    input logic [NumPairs-1:0][31:0] mon_align_mse_i,
    input logic [NumPairs-1:0][DfeW-1:0] slc_align_tap_i,
    output align_status_t align_all_status_o,
    output align_move_t align_all_move_o,
    output logic [NumPairs-1:0] align_slc_follow_o,
    output logic align_seq_quiet_o
);

  localparam int unsigned LevelW = FfeW + 1;
  localparam int unsigned BlockCountW = $clog2(AlignBlockWindows + 1);
  localparam int unsigned PostTap = FfeMainTap + 1;

  // Slot in which the lanes read a tap
  function automatic logic [SlotW-1:0] read_slot(int unsigned tap);
    if (tap < FfeClass0Taps) begin
      return SlotW'(0);
    end else if (tap < FfeClass0Taps + FfeClass1Taps) begin
      return SlotW'(1);
    end
    return SlotW'(2);
  endfunction

  localparam logic [SlotW-1:0] PreSlot = read_slot(FfePreTap);
  localparam logic [SlotW-1:0] PostSlot = read_slot(PostTap);

  logic window_load;
  logic restart;

  assign window_load = tb_i.run & tb_i.win_edge;
  assign restart = seq_align_restart_i;

  // Reference loop settled
  logic [AlignSettleW-1:0] settle_q;
  logic [AlignSettleW-1:0] settle_level;
  logic settled;

  assign settle_level = AlignSettleW'({cfg_i.align.settle, AlignSettleShift'(0)});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (window_load) begin
      if (restart) begin
        settle_q <= '0;
      end else if (seq_align_loop_i.ted && ted_align_freq_locked_i && (settle_q != '1)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  // FREQ_LOCKED already includes the release of the loop hold
  assign settled = cfg_i.role_master ? ted_align_acquired_i :
      (ted_align_freq_locked_i && (settle_q >= settle_level));

  // Precursor levels
  logic signed [LevelW-1:0] minus_level;
  logic signed [LevelW-1:0] plus_level;

  assign minus_level = -$signed(LevelW'({cfg_i.align.minus, AlignLevelShift'(0)}));
  assign plus_level  = $signed(LevelW'({cfg_i.align.plus, AlignLevelShift'(0)}));

  localparam logic [AlignW-1:0] AlignMinus = AlignW'(-1);
  localparam logic [AlignW-1:0] AlignPlus = AlignW'(1);

  logic [NumPairs-1:0][AlignW-1:0] align_q;
  logic [NumPairs-1:0] ask_live;
  logic [NumPairs-1:0] later_live;

  // The lanes read each tap in its own slot only, so we take both taps there.
  // Later slots may already hold a write-back that belongs to the next window.
  // The precursor slot comes first, so its tap is held until the postcursor slot.
  logic [NumPairs-1:0][FfeW-1:0] pre_held;

  if (PreSlot == PostSlot) begin : g_pre_live
    assign pre_held = ffe_align_pre_i;
  end else begin : g_pre_held
    logic [NumPairs-1:0][FfeW-1:0] pre_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pre_q <= '0;
      end else if (tb_i.run && (tb_i.slot == PreSlot)) begin
        pre_q <= ffe_align_pre_i;
      end
    end

    assign pre_held = pre_q;
  end

  always_comb begin
    logic signed [LevelW-1:0] pre;
    logic signed [LevelW-1:0] post;
    logic signed [LevelW-1:0] pre_over_post;
    logic down;
    logic up;
    for (int unsigned p = 0; p < NumPairs; p++) begin
      pre = $signed({pre_held[p][FfeW-1], pre_held[p]});
      post = $signed({ffe_align_post_i[p][FfeW-1], ffe_align_post_i[p]});
      pre_over_post = pre - post;
      down = (cfg_i.align.minus != '0) && (pre <= minus_level) &&
          (pre_over_post <= minus_level) && (align_q[p] != AlignMinus);
      up = (cfg_i.align.plus != '0) && (pre >= plus_level) && (align_q[p] != AlignPlus);
      ask_live[p] = down || up;
      later_live[p] = !down;
    end
  end

  logic [NumPairs-1:0] ask_q;
  logic [NumPairs-1:0] later_q;
  logic [NumPairs-1:0] ask;
  logic [NumPairs-1:0] later;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ask_q   <= '0;
      later_q <= '0;
    end else if (tb_i.run && (tb_i.slot == PostSlot)) begin
      ask_q   <= ask_live;
      later_q <= later_live;
    end
  end

  if (PostSlot == SlotW'(2)) begin : g_post_last
    assign ask   = ask_live;
    assign later = later_live;
  end else begin : g_post_early
    assign ask   = ask_q;
    assign later = later_q;
  end

  // Slide-back, on DFE tap 1 as the lanes read it in slot 0
  localparam int signed TrainingTap = Pam2Level << DfeFracW;
  localparam logic signed [DfeW-1:0] SlideLevel = DfeW'(TrainingTap - (TrainingTap >>> 3));

  logic [NumPairs-1:0] tap_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_low_q <= '0;
    end else if (tb_i.run && (tb_i.slot == SlotW'(0))) begin
      for (int unsigned p = 0; p < NumPairs; p++) begin
        tap_low_q[p] <= $signed(slc_align_tap_i[p]) < SlideLevel;
      end
    end
  end

  // Stall, a high MSE once the grace after the move is over
  localparam logic [AlignFollowW-1:0] StallFollowLevel =
      AlignFollowW'((1 << AlignFollowW) - 1 - AlignStallWindows);

  logic [NumPairs-1:0][AlignFollowW-1:0] follow_q;
  logic [NumPairs-1:0] stall;

  always_comb begin
    for (int unsigned p = 0; p < NumPairs; p++) begin
      stall[p] = (follow_q[p] != '0) && (follow_q[p] <= StallFollowLevel) &&
          ((mon_align_mse_i[p] >> AlignStallMseShift) != '0);
    end
  end

  // Dwell, decision and return
  localparam logic [AlignReturnsW-1:0] ReturnsRetry = AlignReturnsW'(1);
  localparam logic [AlignReturnsW-1:0] ReturnsFinal = AlignReturnsW'(2);

  logic [NumPairs-1:0][AlignDwellW-1:0] dwell_q;
  logic [NumPairs-1:0][BlockCountW-1:0] block_q;
  logic [NumPairs-1:0][AlignReturnsW-1:0] returns_q;
  logic [NumPairs-1:0] active;
  logic [NumPairs-1:0] first_try;
  logic [NumPairs-1:0] retry_wait;
  logic [NumPairs-1:0] retry;
  logic [NumPairs-1:0] decide;
  logic [NumPairs-1:0] fail;
  logic done_q;
  logic training;
  logic adapting;
  logic return_open;

  assign training = (seq_align_state_i == SeqFfe) || (seq_align_state_i == SeqNext);
  assign adapting = (seq_align_state_i >= SeqFfe) && (seq_align_state_i <= SeqDfe);
  assign return_open = adapting && !done_q;

  always_comb begin
    logic [AlignDwellW:0] dwell_next;
    for (int unsigned p = 0; p < NumPairs; p++) begin
      fail[p] = return_open && (align_q[p] == AlignMinus) && (block_q[p] == '0) &&
          (tap_low_q[p] || stall[p]);
      first_try[p] = (returns_q[p] == '0) && training;
      retry_wait[p] = (returns_q[p] == ReturnsRetry) && (align_q[p] == '0);
      retry[p] = retry_wait[p] && adapting && ((mon_align_mse_i[p] >> AlignRetryMseShift) == '0);
      active[p] = cfg_i.align.enable && (cfg_i.ref_pair != PairIdxW'(p)) &&
          (first_try[p] || retry[p]) && settled && !done_q && (block_q[p] == '0) && !fail[p] &&
          ((cfg_i.align.level == '0) || ((mon_align_mse_i[p] >> cfg_i.align.level) == '0));
      dwell_next = {1'b0, dwell_q[p]} + 1'b1;
      decide[p] = active[p] && ask[p] &&
          (dwell_next >= ((AlignDwellW + 1)'(1) << cfg_i.align.dwell));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dwell_q <= '0;
    end else if (window_load) begin
      for (int unsigned p = 0; p < NumPairs; p++) begin
        if (restart || !active[p] || !ask[p] || decide[p]) begin
          dwell_q[p] <= '0;
        end else begin
          dwell_q[p] <= dwell_q[p] + 1'b1;
        end
      end
    end
  end

  // Returns of every pair, kept across a retrain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returns_q <= '0;
    end else if (window_load) begin
      for (int unsigned p = 0; p < NumPairs; p++) begin
        if (restart) begin
          returns_q[p] <= '0;
        end else if (fail[p] && (returns_q[p] != ReturnsFinal)) begin
          returns_q[p] <= returns_q[p] + 1'b1;
        end
      end
    end
  end

  // Block of every pair, also for a return, which a restart does not stop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
    end else if (window_load) begin
      for (int unsigned p = 0; p < NumPairs; p++) begin
        if (decide[p] || fail[p]) begin
          block_q[p] <= BlockCountW'(AlignBlockWindows);
        end else if (block_q[p] != '0) begin
          block_q[p] <= block_q[p] - 1'b1;
        end
      end
    end
  end

  // Moves and returns in flight
  logic [NumPairs-1:0] decided_q;
  logic [NumPairs-1:0] decided_later_q;
  logic [NumPairs-1:0] decided_undo_q;
  logic [NumPairs-1:0] pending_q;
  logic [NumPairs-1:0] apply_q;
  logic [NumPairs-1:0] apply_later_q;
  logic [NumPairs-1:0] apply_undo_q;
  logic [NumPairs-1:0] apply;
  logic flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= '0;
      decided_later_q <= '0;
      decided_undo_q <= '0;
      pending_q <= '0;
      apply_q <= '0;
      apply_later_q <= '0;
      apply_undo_q <= '0;
    end else if (window_load) begin
      decided_q <= decide | fail;
      decided_later_q <= (decide & later) | fail;
      decided_undo_q <= fail;
      pending_q <= decided_q;
      apply_q <= restart ? '0 : decided_q;
      apply_later_q <= decided_later_q;
      apply_undo_q <= decided_undo_q;
    end
  end

  // A move whose edge ends the restart window or comes later is dropped
  assign apply  = restart ? '0 : apply_q;
  assign flight = |(decided_q | pending_q);

  // Gain following for 4095 windows after a move by -1, ended by a return
  logic [NumPairs-1:0] following;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_q <= '0;
    end else if (window_load) begin
      for (int unsigned p = 0; p < NumPairs; p++) begin
        if (restart || fail[p]) begin
          follow_q[p] <= '0;
        end else if (apply[p] && !apply_later_q[p]) begin
          follow_q[p] <= '1;
        end else if (following[p]) begin
          follow_q[p] <= follow_q[p] - 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_following
    assign following[p] = follow_q[p] != '0;
  end

  // Quiet alignment. The sequencer samples it at the window edge, where decide
  // and fail are valid, so it is left combinational.
  logic quiet;

  assign quiet = (decide == '0) && (fail == '0) && !flight && (following == '0);

  // Alignment and final choice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_q <= '0;
      done_q  <= 1'b0;
    end else if (window_load) begin
      if (restart) begin
        align_q <= '0;
        done_q  <= 1'b0;
      end else begin
        for (int unsigned p = 0; p < NumPairs; p++) begin
          if (apply[p]) begin
            align_q[p] <= apply_later_q[p] ? align_q[p] + 1'b1 : align_q[p] - 1'b1;
          end
        end
        // In the DFE state a pair waiting for its retry keeps the choice open
        if ((seq_align_state_i >= SeqDfe) && (seq_align_state_i <= SeqRefresh) && quiet &&
            ((seq_align_state_i >= SeqExport) || (retry_wait == '0))) begin
          done_q <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    align_all_status_o.done = done_q;
    for (int unsigned p = 0; p < NumPairs; p++) begin
      align_all_status_o.pair[p] = align_q[p];
      align_all_move_o.block[p]  = block_q[p] != '0;
    end
    align_all_move_o.carry = flight;
    align_all_move_o.apply = apply;
    align_all_move_o.later = apply_later_q;
    align_all_move_o.undo  = apply & apply_undo_q;
  end

  assign align_slc_follow_o = following;
  assign align_seq_quiet_o  = quiet;

endmodule
