// Lorient-EC shared parameters, formats and interface types
package lor_pkg;

  // ---------------------------------------------------------------------------
  // Size set
  // ---------------------------------------------------------------------------
  // The reduced set keeps three slots per lane, the 12-cycle round and the
  // exact LMS packing, so every rule of the full design still applies.
`ifdef LOR_REDUCED
  localparam int unsigned EcTaps = 32;
  localparam int unsigned EcHeadTaps = 8;
  localparam int unsigned NextTaps = 12;
`else
  localparam int unsigned EcTaps = 224;
  localparam int unsigned EcHeadTaps = 32;
  localparam int unsigned NextTaps = 48;
`endif
  localparam int unsigned FfeTaps = 16;
  localparam int unsigned DfeTaps = 24;

  localparam int unsigned NumPairs = 4;
  localparam int unsigned NumNext = NumPairs * (NumPairs - 1);
  localparam int unsigned PairIdxW = $clog2(NumPairs);

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  localparam int unsigned SlotsPerSym = 3;
  localparam int unsigned SymsPerRound = 4;
  localparam int unsigned SlotW = 2;
  localparam int unsigned PhaseW = 2;

  // ---------------------------------------------------------------------------
  // Lane counts
  // ---------------------------------------------------------------------------
  localparam int unsigned EcLanes = (EcTaps + SlotsPerSym - 1) / SlotsPerSym;
  localparam int unsigned EcHeadLanes = (EcHeadTaps + SlotsPerSym - 1) / SlotsPerSym;
  localparam int unsigned NextLanes = NextTaps / SlotsPerSym;
  localparam int unsigned FfeLanes = 6;

  // Taps per slot class, slot s holding taps with index mod 3 == s
  function automatic int unsigned ec_class_size(int unsigned slot);
    return (EcTaps + SlotsPerSym - 1 - slot) / SlotsPerSym;
  endfunction

  // FFE slot classes of 5, 5 and 6 taps
  localparam int unsigned FfeClass0Taps = 5;
  localparam int unsigned FfeClass1Taps = 5;
  localparam int unsigned FfeClass2Taps = 6;

  // LMS lanes: each serves 12 taps per round, 4 of each slot class
  localparam int unsigned TapsPerLmsLane = SlotsPerSym * SymsPerRound;
  localparam int unsigned LmsLanesPerPair = (EcTaps + FfeTaps) / TapsPerLmsLane;
  localparam int unsigned LmsLanesPerNext = NextTaps / TapsPerLmsLane;
  localparam int unsigned LmsMulLanes = NumPairs * LmsLanesPerPair + NumNext * LmsLanesPerNext;
  localparam int unsigned EcLmsLanes = (EcLanes + SymsPerRound - 1) / SymsPerRound;
  localparam int unsigned DfeLmsLanes = NumPairs * DfeTaps / TapsPerLmsLane;
  // Pair lanes from FfeLmsBase up carry FFE taps in some cycles
  localparam int unsigned FfeLmsBase = (EcTaps / SlotsPerSym) / SymsPerRound;
  localparam int unsigned FfeLmsLanes = LmsLanesPerPair - FfeLmsBase;

  // ---------------------------------------------------------------------------
  // Sample and symbol formats
  // ---------------------------------------------------------------------------
  localparam int unsigned AdcW = 11;
  localparam int unsigned TxW = 10;
  localparam int signed AdcMax = (1 <<< (AdcW - 1)) - 1;
  localparam int signed AdcMin = -(1 <<< (AdcW - 1));

  // Coefficient stated widths and guard bits
  localparam int unsigned GuardW = 8;
  localparam int unsigned EcHeadW = 18;
  localparam int unsigned EcTailW = 12;
  localparam int unsigned NextW = 14;
  localparam int unsigned FfeW = 14;
  localparam int unsigned DfeW = 14;
  localparam int unsigned EcHeadRegW = EcHeadW + GuardW;
  localparam int unsigned EcTailRegW = EcTailW + GuardW;
  localparam int unsigned NextRegW = NextW + GuardW;
  localparam int unsigned FfeRegW = FfeW + GuardW;
  localparam int unsigned DfeRegW = DfeW + GuardW;
  // Widest register, used on the LMS update ports
  localparam int unsigned CoefW = EcHeadRegW;

  // Estimate scale: one EST LSB is 2^-15 ADC LSB
  localparam int unsigned EstFracW = 15;
  localparam int unsigned EcTailShift = 2;
  localparam int unsigned NextShift = 2;
  localparam int unsigned EstW = 27;

  // Summing junction and digital gain
  localparam int unsigned ResidW = 30;
  localparam int unsigned ResidDropW = 11;
  localparam int unsigned ResidQW = 19;
  localparam int unsigned GainW = 16;
  localparam int unsigned GainFracW = 8;
  localparam int unsigned GainAccW = 24;
  localparam int unsigned GainShift = 13;
  // Junction gain G >> 4, 2^-12
  localparam int unsigned JuncGainW = 20;
  localparam int unsigned JuncGainDrop = GainAccW - JuncGainW;
  localparam int unsigned FfeInW = 13;

  // FFE
  localparam int unsigned FfeMainTap = 4;
  localparam int unsigned FfePreTap = FfeMainTap - 1;
  localparam int signed FfeMainValue = 4096;
  localparam int unsigned FfeSumW = 31;
  localparam int unsigned SoftShift = 12;

  // Slicer
  localparam int unsigned SoftW = 14;
  localparam int unsigned ErrW = 14;
  localparam int unsigned DecW = 5;
  // DFE taps carry two fraction bits of the soft unit
  localparam int unsigned DfeFracW = 2;
  localparam int unsigned DfeSumW = 19;
  localparam int signed Pam2Level = 512;
  localparam int unsigned Pam16Step = 64;
  localparam int unsigned ModW = 11;
  localparam int unsigned RebuildShift = 11;

  // Timing loop
  localparam int unsigned TedW = 28;
  localparam int unsigned TedIntW = 32;
  localparam int unsigned TedFreqShift = 8;
  localparam int unsigned PhaseAccW = 28;
  localparam int unsigned PhaseCodeW = 10;
  localparam int unsigned PhaseCodeLsb = 14;
  localparam int unsigned TedGearW = 4;
  localparam int unsigned TedGearStepW = 16;
  localparam int unsigned TedFreqStartW = 16;

  // Front end
  localparam int unsigned PgaW = 6;
  localparam int unsigned AgcBlockSyms = 256;
  localparam int unsigned BlwAccW = 32;
  localparam int unsigned BlwDropW = 4;
  localparam int unsigned ClipCountW = 16;
  localparam int unsigned ClipWindow = 24;
  localparam int unsigned ClipHoldW = 8;

  // Monitor
  localparam int unsigned MseAccW = 40;

  // LMS
  localparam int unsigned MuW = 5;
  localparam int unsigned LeakW = 5;

  // Timing criterion, sequencer thresholds, monitor and diagnostics
  localparam int unsigned TedTargetW = 8;
  localparam int unsigned NumThresholds = 5;
  localparam int unsigned ThreshEcho = 0;
  localparam int unsigned ThreshFfe = 1;
  localparam int unsigned ThreshNext = 2;
  localparam int unsigned ThreshDfe = 3;
  localparam int unsigned ThreshData = 4;
  localparam int unsigned SnrW = 16;
  localparam int unsigned DiagAmpW = 18;
  localparam int unsigned DiagDistW = 24;

  // Coefficient window, word index of byte addresses 0x8000 to 0xFFFC
  localparam int unsigned CoefIndexW = 13;
  localparam int unsigned IrqW = 10;

  // Deskew. A pair's depth is its SKEW plus one minus its alignment, so the
  // FIFOs hold depths 0 to SkewMax + 2 plus the spare entry.
  localparam int unsigned SkewMax = 12;
  localparam int unsigned SkewW = 4;
  localparam int unsigned DeskewDepthMax = SkewMax + 2;
  localparam int unsigned DeskewDepthW = 4;
  localparam int unsigned DeskewEntries = DeskewDepthMax + 2;
  localparam int unsigned DeskewCountW = 5;

  // ---------------------------------------------------------------------------
  // Symbol-rate latencies, in windows after the capture of word n
  // ---------------------------------------------------------------------------
  localparam int unsigned LatEst = 4;
  localparam int unsigned LatFfeIn = 6;
  localparam int unsigned LatSoft = 8;
  localparam int unsigned LatDfeRead = 7;
  localparam int unsigned LatErr = 9;
  localparam int unsigned LatOut = 11;
  localparam int unsigned LatVisible = 2;
  localparam int unsigned LatAfeCode = 4;

  // Master-role follower and realignment. Windows are counted from the
  // window C that first holds the new code: the transmit lines move at the
  // edge into C + RealignShiftDelay, the FFE line closes the gap at the edge into
  // C + RealignFfeDelay and the output side treats the index held in
  // C + RealignOutputDelay.
  localparam int unsigned FollowW = PhaseAccW - PhaseCodeLsb;
  localparam int unsigned CrossHysteresis = 16;
  localparam int unsigned RealignShiftDelay = LatAfeCode;
  localparam int unsigned RealignBlockBefore = 2;
  localparam int unsigned RealignBlockAfter = 36 + FfeMainTap;
  localparam int unsigned RealignFfeDelay = RealignShiftDelay + LatFfeIn + FfeMainTap;
  localparam int unsigned RealignOutputDelay = RealignShiftDelay + FfeMainTap + LatErr;
  // The code holds one window longer than the latest consumer, so no unit
  // ever has two realignments in flight
  localparam int unsigned CrossHold = RealignOutputDelay + 1;
  localparam int unsigned CrossHoldW = 5;
  // Transmit line look-ahead and the range of the line offset. The input
  // buffer of each line holds the newest 2 * LineAhead words.
  localparam int unsigned LineAhead = 2;
  localparam int unsigned LineOffsetMax = 2;
  localparam int unsigned LineOffW = 3;
  localparam int unsigned LineBufferWords = 2 * LineAhead;
  // Shortest AGC state after a start-up restart
  localparam int unsigned RestartAgcWindows = 19;
  // Per-pair symbol alignment, -1, 0 or +1. A move decided in window T_d acts
  // at the edge that ends T_d + AlignApplyDelay, and the pair's qualify is low
  // in windows T_d + 1 to T_d + AlignBlockWindows.
  localparam int unsigned AlignW = 2;
  localparam int unsigned AlignApplyDelay = 2;
  localparam int unsigned AlignBlockWindows = 29;
  localparam int unsigned AlignLevelShift = 8;
  localparam int unsigned AlignSettleShift = 8;
  localparam int unsigned AlignDwellW = 16;
  localparam int unsigned AlignSettleW = 16;
  localparam int unsigned AlignFollowW = 12;
  localparam int unsigned AlignStallWindows = 512;
  localparam int unsigned AlignStallMseShift = 17;
  // A pair that returned once is moved again below this MSE, and a second
  // return ends its check until a restart
  localparam int unsigned AlignRetryMseShift = 12;
  localparam int unsigned AlignReturnsW = 2;
  localparam int unsigned AnnounceLead = 32;
  localparam int unsigned SwitchWindow = 24;

  // Transmit line ages the LMS reads: tap j of a canceller at age TxRegAge + j
  localparam int unsigned TxRegAge = LatErr + FfeMainTap;
  localparam int unsigned TxLineDepth = EcTaps + TxRegAge;
  // FFE regressor x_f(T-9-k) is at FFE line age k + 3
  localparam int unsigned FfeRegAge = LatErr - LatFfeIn;
  localparam int unsigned FfeLineDepth = FfeTaps + FfeRegAge;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    SeqIdle   = 4'd0,
    SeqAgc    = 4'd1,
    SeqEcho   = 4'd2,
    SeqFfe    = 4'd3,
    SeqNext   = 4'd4,
    SeqDfe    = 4'd5,
    SeqExport = 4'd6,
    SeqData   = 4'd7,
    SeqQuiet  = 4'd8,
    SeqRefresh = 4'd9
  } seq_state_e;

  typedef enum logic [1:0] {
    SlcResidual = 2'd0,
    SlcTraining = 2'd1,
    SlcData     = 2'd2
  } slicer_mode_e;

  typedef enum logic [1:0] {
    TxSilence = 2'd0,
    TxTraining = 2'd1,
    TxData = 2'd2
  } tx_mode_e;

  // Coefficient groups of the step-size schedule
  typedef enum logic [2:0] {
    GrpEcHead = 3'd0,
    GrpEcTail = 3'd1,
    GrpNext   = 3'd2,
    GrpFfe    = 3'd3,
    GrpDfe    = 3'd4
  } coef_group_e;
  localparam int unsigned NumGroups = 5;

  // ---------------------------------------------------------------------------
  // Interface structs
  // ---------------------------------------------------------------------------
  // Time base from lor_afe_if. slot and phase give the current cycle's slot and
  // the current window's round phase, win_edge is high in every slot-2 cycle
  // and run is high in every cycle that belongs to a window.
  typedef struct packed {
    logic run;
    logic win_edge;
    logic [SlotW-1:0] slot;
    logic [PhaseW-1:0] phase;
  } timebase_t;

  // Slicer results for one pair, held for one window. sign is the training
  // decision's sign bit (1 for -1).
  typedef struct packed {
    logic [SoftW-1:0] soft_value;
    logic [SoftW-1:0] unreduced;
    logic [SoftW-1:0] rebuilt;
    logic [ErrW-1:0] err;
    logic [DecW-1:0] dec;
    logic sign;
    logic impulse;
    logic erasure;
    logic qualify;
    logic valid;
  } slicer_out_t;

  // Per-group adaptation controls from the sequencer
  typedef struct packed {
    logic enable;
    logic [MuW-1:0] mu;
    logic [LeakW-1:0] leak;
  } group_ctrl_t;

  // Loop enables from the sequencer
  typedef struct packed {
    logic agc;
    logic gain;
    logic blw;
    logic ted;
    logic mse;
    logic hold;
    // Slave-role frequency acquisition window of the echo state
    logic freq;
  } loop_ctrl_t;

  // Step-size schedule entry for one group
  typedef struct packed {
    logic freeze;
    logic [3:0] start_state;
    logic [MuW-1:0] mu_acquire;
    logic [MuW-1:0] mu_track;
    logic [LeakW-1:0] leak;
  } group_cfg_t;

  // ALIGN_CTRL fields, levels in sixteenths of the FFE main tap
  typedef struct packed {
    logic [7:0] settle;
    logic [4:0] plus;
    logic [3:0] level;
    logic [3:0] minus;
    logic [3:0] dwell;
    logic enable;
  } align_ctrl_t;

  // Configuration from lor_csr to the datapath
  typedef struct packed {
    logic start;
    logic role_master;
    logic [PairIdxW-1:0] ref_pair;
    logic [NumPairs-1:0][SkewW-1:0] skew;
    logic [NumPairs-1:0][PairIdxW-1:0] pair_map;
    logic [NumPairs-1:0] polarity;
    logic [GainW-1:0] gain_init;
    logic [4:0] gain_shift;
    logic [4:0] blw_shift;
    logic [4:0] ted_kp_shift;
    logic [4:0] ted_ki_shift;
    logic [AdcW-1:0] agc_high;
    logic [AdcW-1:0] agc_low;
    logic [ClipHoldW-1:0] clip_hold;
    logic [ErrW-1:0] impulse_threshold;
    logic [3:0] mse_shift;
    group_cfg_t [NumGroups-1:0] group;
    logic [19:0] dur_agc;
    logic [19:0] dur_echo;
    logic [19:0] dur_ffe;
    logic [19:0] dur_next;
    logic [19:0] dur_dfe;
    logic [19:0] dur_refresh;
    logic [3:0] start_gain;
    logic [3:0] start_blw;
    logic [3:0] start_ted;
    // Timing criterion and master-role loop
    logic [TedTargetW-1:0] ted_target;
    logic [7:0] ted_slew;
    logic [2:0] ted_deadband;
    logic [15:0] ted_acquire;
    logic [4:0] ted_hold_level;
    logic [15:0] ted_hold_step;
    // Slave-role gear shift, off while the step is 0
    logic [4:0] ted_gear_kp_acq;
    logic [4:0] ted_gear_ki_acq;
    logic [TedGearStepW-1:0] ted_gear_step;
    // Slave-role frequency acquisition in the echo state, off while 0
    logic [TedFreqStartW-1:0] ted_freq_start;
    // Convergence thresholds of the adaptation phases and of export
    logic [NumThresholds-1:0][31:0] mse_threshold;
    // MSE alarm and retrain
    logic alarm_enable;
    logic [3:0] retrain_state;
    logic [15:0] alarm_holdoff;
    logic [31:0] alarm_threshold;
    // Cable diagnostics, diag_start is high for one window
    logic diag_start;
    logic [PairIdxW-1:0] diag_pair;
    logic [7:0] diag_first_tap;
    logic [15:0] diag_tap_length;
    align_ctrl_t align;
  } csr_cfg_t;

  // Status from the datapath to lor_csr
  typedef struct packed {
    logic [3:0] seq_state;
    logic export_ready;
    logic [NumPairs-1:0][PgaW-1:0] pga;
    logic [PhaseCodeW-1:0] phase_code;
    logic [NumPairs-1:0][31:0] mse;
    logic [NumPairs-1:0][ClipCountW-1:0] clip_count;
    logic [NumPairs-1:0][ClipCountW-1:0] impulse_count;
    logic [NumPairs-1:0][GainW-1:0] gain;
    logic phase_acquired;
    logic [NumPairs-1:0] mse_alarm;
    logic [15:0] restart_count;
    logic [15:0] retrain_count;
    logic [NumPairs-1:0][SnrW-1:0] snr;
    logic diag_busy;
    logic [7:0] diag_tap;
    logic [DiagAmpW-1:0] diag_amplitude;
    logic [DiagDistW-1:0] diag_distance;
    logic line_block;
    logic freq_locked;
    logic signed [LineOffW-1:0] line_offset;
    logic [TedGearW-1:0] gear;
    logic align_done;
    logic [NumPairs-1:0][AlignW-1:0] align;
  } csr_status_t;

  // Interrupt sources, each a one-cycle event pulse from the datapath. The
  // field order gives the IRQ_STATUS bit, export_ready in bit 0.
  typedef struct packed {
    logic line_block;
    logic diag_done;
    logic impulse;
    logic restart;
    logic retrain;
    logic mse_alarm;
    logic state_change;
    logic clip;
    logic data_mode;
    logic export_ready;
  } irq_events_t;

  // Coefficient window between lor_csr and lor_lms. The request is held from
  // the APB setup phase until done, which is high for one cycle. It carries
  // the register's CTRL.REF_PAIR, because the configuration copy takes a CTRL
  // write only at a later window edge.
  typedef struct packed {
    logic req;
    logic write;
    logic [PairIdxW-1:0] ref_pair;
    logic [CoefIndexW-1:0] index;
    logic [31:0] wdata;
  } coef_req_t;

  typedef struct packed {
    logic done;
    logic err;
    logic [31:0] rdata;
  } coef_rsp_t;

  // Symbol alignment of every physical pair, and whether the choice is final
  typedef struct packed {
    logic done;
    logic [NumPairs-1:0][AlignW-1:0] pair;
  } align_status_t;

  // Alignment moves in flight, every field held for whole windows. For a move
  // decided in window T_d, block is held in T_d + 1 to T_d + 29 and carry in
  // T_d + 1 and T_d + 2. apply is held in T_d + 2 unless a start-up restart
  // dropped the move, and the pair's FFE and DFE registers move at the edge
  // that ends it, one tap later when later is set. A return after a failed
  // move by -1 comes the same way with later and undo set, and the pair's
  // registers then take back what that move dropped.
  typedef struct packed {
    logic [NumPairs-1:0] block;
    logic carry;
    logic [NumPairs-1:0] apply;
    logic [NumPairs-1:0] later;
    logic [NumPairs-1:0] undo;
  } align_move_t;

  // Realignment in the master role, held for the one window C whose phase
  // code first carries the new whole-symbol part. The transmit lines move at
  // the edge that ends window C + RealignShiftDelay - 1.
  typedef struct packed {
    logic valid;
    logic forward;
  } realign_t;

  // ---------------------------------------------------------------------------
  // Arithmetic helpers, used by the RTL and mirrored by the reference model
  // ---------------------------------------------------------------------------
  // Saturation bounds of a signed width
  function automatic longint signed smax(int unsigned width);
    return (longint'(1) <<< (width - 1)) - 1;
  endfunction

  function automatic longint signed smin(int unsigned width);
    return -(longint'(1) <<< (width - 1));
  endfunction

endpackage
