// Slicers of the four pairs with their DFE taps and mode control
//
// The mode of each index follows the sequencer state held in its slicing
// window. After the PCS announcement every pair leaves training at its own
// window, counted from the first data window and moved earlier by the pair's
// deskew depth, so all four switch on the same precoded symbol at the output.
// The DFE tap registers and their LMS update port also live here, and they
// follow an alignment move one tap earlier and the return after it.
module lor_slicer
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // The run flag, most configuration fields and most loop controls are not
    // used by the slicers
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    input seq_state_e seq_slc_state_i,
    input loop_ctrl_t seq_slc_loop_i,
    input realign_t ted_slc_realign_i,
    // The carry belongs to the LMS engine, and the done bit is not needed
    input align_move_t align_slc_move_i,
    input align_status_t align_slc_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumPairs-1:0] align_slc_follow_i,
    input logic [NumPairs-1:0][SoftW-1:0] ffe_slc_soft_s8_i,
    input logic [NumPairs-1:0] rxf_slc_clip_block_i,
    input logic [NumPairs-1:0][GainW-1:0] rxf_slc_gain_i,
    output slicer_out_t [NumPairs-1:0] slc_all_out_s9_o,
    output logic [NumPairs-1:0] slc_all_qualify_o,
    output logic slc_mon_realign_block_o,
    output logic [NumPairs-1:0] slc_mon_align_block_o,
    output logic [NumPairs-1:0][DfeTaps-1:0] slc_lms_dec_hist_s9_o,
    output logic [NumPairs-1:0][DfeW-1:0] slc_align_tap_o,
    output logic [DfeLmsLanes-1:0][CoefW-1:0] slc_lms_coef_o,
    input logic [DfeLmsLanes-1:0][CoefW-1:0] lms_slc_coef_i,
    input logic [DfeLmsLanes-1:0] lms_slc_wen_i,
    input logic [DfeLmsLanes-1:0] lms_slc_owned_i
);

  localparam int unsigned TapIdxW = $clog2(DfeTaps);
  localparam int unsigned WindowCountW = 4;
  // First data window to the slicing window of index T_a + 32 - 11 - depth
  localparam int unsigned SwitchDelay = AnnounceLead - LatOut + LatSoft - 1;
  localparam int unsigned DataCountW = 6;
  localparam int unsigned DataCountMax = (1 << DataCountW) - 1;
  localparam int unsigned LanesPerPair = DfeLmsLanes / NumPairs;
  localparam int unsigned TapsPerLane = DfeTaps / LanesPerPair;

  // Window count for the valid flag
  logic [WindowCountW-1:0] window_count_q;
  logic index_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= '0;
    end else if (tb_i.win_edge && (window_count_q < WindowCountW'(LatErr))) begin
      window_count_q <= window_count_q + WindowCountW'(1);
    end
  end

  // The first window edge starts window 0, so the count is T + 1 in window T
  // and the result loaded at its end belongs to index T - 8
  assign index_valid = window_count_q >= WindowCountW'(LatErr);

  // Windows since the state became data. The count runs on after a retrain
  // and restarts only in export, because the switch window of the indices
  // sliced before the retrain still applies in the retrain state.
  logic data_state;
  logic [DataCountW-1:0] data_count_q;

  assign data_state = (seq_slc_state_i == SeqData) || (seq_slc_state_i == SeqQuiet) ||
      (seq_slc_state_i == SeqRefresh);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_count_q <= '0;
    end else if (tb_i.win_edge) begin
      if (seq_slc_state_i == SeqExport) begin
        data_count_q <= '0;
      end else if ((data_state || (data_count_q != '0)) &&
                   (data_count_q != DataCountW'(DataCountMax))) begin
        data_count_q <= data_count_q + DataCountW'(1);
      end
    end
  end

  // Switch point per pair. The deskew depth SKEW + 1 - alignment is taken
  // from the window of the announcement and kept, so a later SKEW write
  // cannot move a pair back to training.
  logic [NumPairs-1:0][DataCountW-1:0] depth_last_q;
  logic [NumPairs-1:0][DataCountW-1:0] switch_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_last_q   <= '0;
      switch_start_q <= '0;
    end else if (tb_i.win_edge) begin
      for (int unsigned p = 0; p < NumPairs; p++) begin
        depth_last_q[p] <= ((cfg_i.skew[p] > SkewW'(SkewMax)) ? DataCountW'(SkewMax) :
            DataCountW'(cfg_i.skew[p])) + DataCountW'(1) -
            DataCountW'($signed(align_slc_status_i.pair[p]));
      end
      if (data_state && (data_count_q == '0)) begin
        for (int unsigned p = 0; p < NumPairs; p++) begin
          switch_start_q[p] <= DataCountW'(SwitchDelay) - depth_last_q[p];
        end
      end
    end
  end

  // Mode per pair. No pair switches before window 16 of the data state, so
  // the first data window does not need its switch point yet.
  slicer_mode_e [NumPairs-1:0] pair_mode;
  logic [NumPairs-1:0] pair_switch;

  always_comb begin
    logic switched;
    for (int unsigned p = 0; p < NumPairs; p++) begin
      switched = (data_count_q != '0) && (data_count_q >= switch_start_q[p]);
      pair_switch[p] = switched && (data_count_q < switch_start_q[p] + DataCountW'(SwitchWindow));
      unique case (seq_slc_state_i)
        SeqFfe, SeqNext, SeqDfe, SeqExport: pair_mode[p] = SlcTraining;
        SeqData, SeqQuiet, SeqRefresh: pair_mode[p] = switched ? SlcData : SlcTraining;
        default: pair_mode[p] = SlcResidual;
      endcase
    end
  end

  // Realignment block
  // Qualify drops in windows C + 2 to C + 44 of a realignment held in window
  // C, and the monitor skips the errors of the same windows. The valid bit is
  // delayed to C + 1 and then loads the window count.
  localparam int unsigned BlockLead = RealignShiftDelay - RealignBlockBefore;
  localparam int unsigned BlockDelayW = BlockLead - 1;
  localparam int unsigned BlockWindows = RealignBlockBefore + RealignBlockAfter + 1;
  localparam int unsigned BlockCountW = $clog2(BlockWindows + 1);

  logic [BlockDelayW-1:0] realign_delay_q;
  logic [BlockCountW-1:0] realign_count_q;
  logic realign_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      realign_delay_q <= '0;
      realign_count_q <= '0;
    end else if (tb_i.win_edge) begin
      realign_delay_q <= BlockDelayW'({realign_delay_q, ted_slc_realign_i.valid});
      if (realign_delay_q[BlockDelayW-1]) begin
        realign_count_q <= BlockCountW'(BlockWindows);
      end else if (realign_count_q != '0) begin
        realign_count_q <= realign_count_q - 1'b1;
      end
    end
  end

  assign realign_block = realign_count_q != '0;
  assign slc_mon_realign_block_o = realign_block;

  // DFE tap registers
  logic [NumPairs-1:0][DfeTaps-1:0][DfeRegW-1:0] tap_q;
  logic [NumPairs-1:0][DfeTaps-1:0] lane_wen;
  logic [NumPairs-1:0][DfeTaps-1:0][DfeRegW-1:0] lane_wdata;
  logic [NumPairs-1:0][DfeTaps-1:0] tap_wen;
  logic [NumPairs-1:0][DfeTaps-1:0][DfeRegW-1:0] tap_wdata;
  logic [NumPairs-1:0][DfeTaps-1:0][DfeRegW-1:0] tap_written;
  logic [NumPairs-1:0][DfeTaps-1:0][DfeW-1:0] tap_stated;
  logic [NumPairs-1:0] tap_move;

  // Lane dl serves pair dl / 2 and taps 12 (dl mod 2) + 3 q + s + 1. The
  // write goes to the tap read one window earlier.
  logic [PhaseW-1:0] write_phase;
  logic [TapIdxW-1:0] read_round;
  logic [TapIdxW-1:0] write_round;

  assign write_phase = tb_i.phase - PhaseW'(1);
  assign read_round  = TapIdxW'(SlotsPerSym * tb_i.phase + tb_i.slot);
  assign write_round = TapIdxW'(SlotsPerSym * write_phase + tb_i.slot);

  always_comb begin
    logic [PairIdxW-1:0] pair;
    logic [ TapIdxW-1:0] lane_base;
    lane_wen   = '0;
    lane_wdata = '0;
    for (int unsigned dl = 0; dl < DfeLmsLanes; dl++) begin
      pair = PairIdxW'(dl / LanesPerPair);
      lane_base = TapIdxW'(TapsPerLane * (dl % LanesPerPair));
      slc_lms_coef_o[dl] = {
        {(CoefW - DfeRegW) {tap_q[pair][lane_base+read_round][DfeRegW-1]}},
        tap_q[pair][lane_base+read_round]
      };
      if (lms_slc_wen_i[dl]) begin
        lane_wen[pair][lane_base+write_round]   = 1'b1;
        lane_wdata[pair][lane_base+write_round] = lms_slc_coef_i[dl][DfeRegW-1:0];
      end
    end
  end

  // Tap 1 follows the gain
  // While lor_align holds the follow flag after a move by -1, the reference r
  // steps by its own eighth toward the gain, once per round in the read window
  // of tap 1, and the write-back of tap 1 then carries w +/- (w >>> 3).
  localparam int unsigned FollowShift = 3;
  localparam logic [PhaseW-1:0] FollowReadPhase = '0;
  localparam int unsigned ScaleW = DfeRegW + 1;

  logic [NumPairs-1:0] move_earlier;
  logic [NumPairs-1:0][GainW-1:0] follow_ref_q;
  logic [NumPairs-1:0][GainW:0] follow_up_s1_q;
  logic [NumPairs-1:0][GainW-1:0] follow_down_s1_q;
  logic [NumPairs-1:0] follow_live_s1_q;
  logic [NumPairs-1:0] follow_raise_q;
  logic [NumPairs-1:0] follow_lower_q;
  logic [NumPairs-1:0] follow_write;
  logic follow_window;

  for (genvar p = 0; p < NumPairs; p++) begin : g_move_earlier
    assign move_earlier[p] = align_slc_move_i.apply[p] && !align_slc_move_i.later[p];
  end

  assign follow_window = (tb_i.phase == FollowReadPhase) && (seq_slc_state_i <= SeqDfe) &&
      !cfg_i.group[GrpDfe].freeze;

  // Reference
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_ref_q <= '0;
    end else if (tb_i.win_edge) begin
      for (int unsigned p = 0; p < NumPairs; p++) begin
        if (move_earlier[p]) begin
          follow_ref_q[p] <= rxf_slc_gain_i[p];
        end else if (follow_raise_q[p]) begin
          follow_ref_q[p] <= follow_up_s1_q[p][GainW-1:0];
        end else if (follow_lower_q[p]) begin
          follow_ref_q[p] <= follow_down_s1_q[p];
        end
      end
    end
  end

  // Bounds r +/- d in slot 0, compared with the gain in slot 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_up_s1_q   <= '0;
      follow_down_s1_q <= '0;
      follow_live_s1_q <= '0;
    end else if (tb_i.run && (tb_i.slot == SlotW'(0))) begin
      for (int unsigned p = 0; p < NumPairs; p++) begin
        follow_up_s1_q[p] <= {1'b0, follow_ref_q[p]} + (GainW + 1)'(follow_ref_q[p] >> FollowShift);
        follow_down_s1_q[p] <= follow_ref_q[p] - (follow_ref_q[p] >> FollowShift);
        follow_live_s1_q[p] <= follow_window && align_slc_follow_i[p] &&
            ((follow_ref_q[p] >> FollowShift) != '0);
      end
    end
  end

  // The step holds from slot 1 of the read window to the write-back in slot 0
  // of the next one. A move by -1 at the edge between wins, so tap 1 keeps
  // the training level.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_raise_q <= '0;
      follow_lower_q <= '0;
    end else if (tb_i.win_edge) begin
      follow_raise_q <= follow_raise_q & ~move_earlier;
      follow_lower_q <= follow_lower_q & ~move_earlier;
    end else if (tb_i.run && (tb_i.slot == SlotW'(1))) begin
      for (int unsigned p = 0; p < NumPairs; p++) begin
        follow_raise_q[p] <= follow_live_s1_q[p] && ({1'b0, rxf_slc_gain_i[p]} >= follow_up_s1_q[p]);
        follow_lower_q[p] <= follow_live_s1_q[p] && (rxf_slc_gain_i[p] <= follow_down_s1_q[p]);
      end
    end
  end

  // Write-back of tap 1, where a window write or the clear round wins
  always_comb begin
    logic [DfeRegW-1:0] word;
    logic signed [ScaleW-1:0] wide;
    logic signed [ScaleW-1:0] scaled;
    tap_wen   = lane_wen;
    tap_wdata = lane_wdata;
    for (int unsigned p = 0; p < NumPairs; p++) begin
      follow_write[p] = (follow_raise_q[p] || follow_lower_q[p]) && tb_i.run &&
          (tb_i.slot == SlotW'(0));
      word = lane_wen[p][0] ? lane_wdata[p][0] : tap_q[p][0];
      wide = $signed({word[DfeRegW-1], word});
      scaled = follow_raise_q[p] ? wide + (wide >>> FollowShift) : wide - (wide >>> FollowShift);
      if (follow_write[p] && !lms_slc_owned_i[LanesPerPair*p]) begin
        tap_wen[p][0] = 1'b1;
        if (scaled > ScaleW'(smax(DfeRegW))) begin
          tap_wdata[p][0] = DfeRegW'(smax(DfeRegW));
        end else if (scaled < ScaleW'(smin(DfeRegW))) begin
          tap_wdata[p][0] = DfeRegW'(smin(DfeRegW));
        end else begin
          tap_wdata[p][0] = scaled[DfeRegW-1:0];
        end
      end
    end
  end

  // A move one tap earlier makes the old cursor the first postcursor, so tap 1
  // starts at the training level and the others move one place along, after
  // the write-back of the same edge. A move one tap later leaves the DFE. A
  // return moves every tap back one place and refills the last tap from the
  // copy kept at the move by -1.
  localparam logic [DfeRegW-1:0] CursorTapReg = DfeRegW'(Pam2Level << DfeFracW) << GuardW;

  logic [NumPairs-1:0] tap_return;
  logic [NumPairs-1:0][DfeRegW-1:0] last_saved_q;

  for (genvar p = 0; p < NumPairs; p++) begin : g_tap_pair
    assign tap_move[p] = move_earlier[p] && tb_i.win_edge;
    assign tap_return[p] = align_slc_move_i.apply[p] && align_slc_move_i.later[p] &&
        align_slc_move_i.undo[p] && tb_i.win_edge;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_saved_q[p] <= '0;
      end else if (tap_move[p]) begin
        last_saved_q[p] <= tap_written[p][DfeTaps-1];
      end
    end

    for (genvar k = 0; k < DfeTaps; k++) begin : g_tap
      logic [DfeRegW-1:0] tap_moved;
      logic [DfeRegW-1:0] tap_returned;

      assign tap_written[p][k] = tap_wen[p][k] ? tap_wdata[p][k] : tap_q[p][k];

      if (k == 0) begin : g_first
        assign tap_moved = CursorTapReg;
      end else begin : g_later
        assign tap_moved = tap_written[p][k-1];
      end

      if (k == DfeTaps - 1) begin : g_last
        assign tap_returned = last_saved_q[p];
      end else begin : g_earlier
        assign tap_returned = tap_written[p][k+1];
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tap_q[p][k] <= '0;
        end else if (tap_move[p] || tap_return[p] || tap_wen[p][k]) begin
          if (tap_move[p]) begin
            tap_q[p][k] <= tap_moved;
          end else if (tap_return[p]) begin
            tap_q[p][k] <= tap_returned;
          end else begin
            tap_q[p][k] <= tap_wdata[p][k];
          end
        end
      end

      assign tap_stated[p][k] = tap_q[p][k][DfeRegW-1:GuardW];
    end

    assign slc_align_tap_o[p] = tap_stated[p][0];
  end

  // Pair slicers
  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    lor_slc_pair u_pair (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .tb_slot_i(tb_i.slot),
        .tb_win_edge_i(tb_i.win_edge),
        .seq_slc_mode_i(pair_mode[p]),
        .seq_slc_echo_i(seq_slc_state_i == SeqEcho),
        .seq_slc_switch_i(pair_switch[p]),
        .seq_slc_valid_i(index_valid),
        .cfg_slc_impulse_threshold_i(cfg_i.impulse_threshold),
        .dfe_slc_tap_i(tap_stated[p]),
        .ffe_slc_soft_s8_i(ffe_slc_soft_s8_i[p]),
        .slc_all_out_s9_o(slc_all_out_s9_o[p]),
        .slc_lms_dec_hist_s9_o(slc_lms_dec_hist_s9_o[p])
    );

    assign slc_all_qualify_o[p] = slc_all_out_s9_o[p].qualify && !rxf_slc_clip_block_i[p] &&
        !seq_slc_loop_i.hold && !realign_block && !align_slc_move_i.block[p];
  end

  assign slc_mon_align_block_o = align_slc_move_i.block;

endmodule
