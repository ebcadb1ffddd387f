// APB4 register block
//
// An APB4 slave holds the control and schedule registers, reads the datapath
// status and raises the interrupt. The datapath never sees the registers
// directly. It gets a shadow copy that we load at every window edge, so a
// setting changes only between two windows. Registers answer with no wait
// states, while a coefficient window access is passed to lor_lms and waits for
// its answer.
module lor_csr
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Accesses are word aligned, the byte offset is ignored
    input logic [15:0] paddr_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes are accepted and ignored
    input logic [2:0] pprot_i,
    // Only the window edge of the time base is used here
    input timebase_t tb_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,
    output logic irq_o,
    input logic dp_csr_ready_i,
    input csr_status_t dp_csr_status_i,
    input logic rxf_csr_clip_event_i,
    // verilator lint_off UNUSEDSIGNAL
    // The clip event comes from lor_rxfront instead
    input irq_events_t dp_csr_irq_events_i,
    // verilator lint_on UNUSEDSIGNAL
    input coef_rsp_t lms_csr_coef_rsp_i,
    output coef_req_t csr_lms_coef_req_o,
    output logic csr_rst_soft_reset_o,
    output csr_cfg_t csr_all_cfg_o
);

  localparam int unsigned DataW = 32;
  localparam int unsigned WordAddrW = 14;
  localparam int unsigned DurW = 20;

  // Read-only and status word addresses
  localparam logic [WordAddrW-1:0] WordId = 14'h0000;
  localparam logic [WordAddrW-1:0] WordStatus = 14'h0002;
  localparam logic [WordAddrW-1:0] WordIrqStatus = 14'h0003;
  localparam logic [WordAddrW-1:0] WordMse = 14'h0020;
  localparam logic [WordAddrW-1:0] WordCount = 14'h0024;
  localparam logic [WordAddrW-1:0] WordPga = 14'h0028;
  localparam logic [WordAddrW-1:0] WordPhase = 14'h0029;
  localparam logic [WordAddrW-1:0] WordGain = 14'h002A;
  localparam logic [WordAddrW-1:0] WordRestarts = 14'h003A;
  localparam logic [WordAddrW-1:0] WordSnr = 14'h003C;
  localparam logic [WordAddrW-1:0] WordDiagTap = 14'h0040;
  localparam logic [WordAddrW-1:0] WordDiagAmplitude = 14'h0041;
  localparam logic [WordAddrW-1:0] WordDiagDistance = 14'h0042;
  localparam logic [WordAddrW-1:0] WordAlign = 14'h0043;

  localparam logic [DataW-1:0] IdValue = 32'h4C4F_4543;

  // Control and status bits
  localparam int unsigned CtrlStart = 0;
  localparam int unsigned CtrlSoftReset = 1;
  localparam int unsigned CtrlRoleMaster = 2;
  localparam int unsigned CtrlRefPair = 4;
  localparam int unsigned StatusExportReady = 4;
  localparam int unsigned StatusDpReady = 5;
  localparam int unsigned StatusDataMode = 6;
  localparam int unsigned StatusPhaseAcquired = 7;
  localparam int unsigned StatusDiagBusy = 8;
  localparam int unsigned StatusLineBlock = 9;
  localparam int unsigned StatusFreqLocked = 10;
  localparam int unsigned StatusAlignDone = 11;
  localparam int unsigned StatusMseAlarm = 12;
  localparam int unsigned PhaseLineOffset = 16;
  localparam int unsigned PhaseGear = 24;
  localparam int unsigned DiagCtrlStart = 0;

  // Read-write registers
  typedef enum logic [5:0] {
    RegCtrl,
    RegIrqEnable,
    RegDurAgc,
    RegDurEcho,
    RegDurFfe,
    RegDurNext,
    RegDurDfe,
    RegDurRefresh,
    RegGroupEcHead,
    RegGroupEcTail,
    RegGroupNext,
    RegGroupFfe,
    RegGroupDfe,
    RegLoopStart,
    RegLoopGain,
    RegGainInit,
    RegAgc,
    RegImpulse,
    RegMseCtrl,
    RegSkew,
    RegPairMap,
    RegTedCtrl,
    RegTedAcquire,
    RegMseThreshEcho,
    RegMseThreshFfe,
    RegMseThreshNext,
    RegMseThreshDfe,
    RegMseThreshData,
    RegAlarmCtrl,
    RegAlarmThresh,
    RegDiagCtrl,
    RegTedHold,
    RegTedGear,
    RegTedFreq,
    RegAlignCtrl
  } rw_reg_e;

  localparam int unsigned NumRwRegs = 35;

  typedef logic [NumRwRegs-1:0][DataW-1:0] rw_image_t;

  function automatic logic [WordAddrW-1:0] rw_word(rw_reg_e reg_index);
    unique case (reg_index)
      RegCtrl: return 14'h0001;
      RegIrqEnable: return 14'h0004;
      RegDurAgc: return 14'h0005;
      RegDurEcho: return 14'h0006;
      RegDurFfe: return 14'h0007;
      RegDurNext: return 14'h0008;
      RegDurDfe: return 14'h0009;
      RegDurRefresh: return 14'h000A;
      RegGroupEcHead: return 14'h000C;
      RegGroupEcTail: return 14'h000D;
      RegGroupNext: return 14'h000E;
      RegGroupFfe: return 14'h000F;
      RegGroupDfe: return 14'h0010;
      RegLoopStart: return 14'h0011;
      RegLoopGain: return 14'h0012;
      RegGainInit: return 14'h0013;
      RegAgc: return 14'h0014;
      RegImpulse: return 14'h0015;
      RegMseCtrl: return 14'h0016;
      RegSkew: return 14'h0018;
      RegPairMap: return 14'h0019;
      RegTedCtrl: return 14'h0030;
      RegTedAcquire: return 14'h0031;
      RegMseThreshEcho: return 14'h0032;
      RegMseThreshFfe: return 14'h0033;
      RegMseThreshNext: return 14'h0034;
      RegMseThreshDfe: return 14'h0035;
      RegMseThreshData: return 14'h0036;
      RegAlarmCtrl: return 14'h0037;
      RegAlarmThresh: return 14'h0038;
      RegDiagCtrl: return 14'h0039;
      RegTedHold: return 14'h003B;
      RegTedGear: return 14'h0045;
      RegTedFreq: return 14'h0046;
      RegAlignCtrl: return 14'h0044;
      default: return '1;
    endcase
  endfunction

  // Implemented bits, the rest read as 0
  function automatic logic [DataW-1:0] rw_mask(rw_reg_e reg_index);
    unique case (reg_index)
      RegCtrl: return 32'h0000_0037;
      RegIrqEnable: return 32'h0000_03FF;
      RegDurAgc, RegDurEcho, RegDurFfe, RegDurNext, RegDurDfe, RegDurRefresh: return 32'h000F_FFFF;
      RegGroupEcHead, RegGroupEcTail, RegGroupNext, RegGroupFfe, RegGroupDfe: return 32'h8F1F_1F1F;
      RegLoopStart: return 32'h000F_0F0F;
      RegLoopGain: return 32'h1F1F_1F1F;
      RegGainInit: return 32'h0000_FFFF;
      RegAgc: return 32'h07FF_07FF;
      RegImpulse: return 32'h3FFF_00FF;
      RegMseCtrl: return 32'h0000_000F;
      RegSkew: return 32'h0000_FFFF;
      RegPairMap: return 32'h0000_0FFF;
      RegTedCtrl: return 32'h0007_FFFF;
      RegTedAcquire: return 32'h0000_FFFF;
      RegMseThreshEcho, RegMseThreshFfe, RegMseThreshNext, RegMseThreshDfe, RegMseThreshData:
      return 32'hFFFF_FFFF;
      RegAlarmCtrl: return 32'h800F_FFFF;
      RegAlarmThresh: return 32'hFFFF_FFFF;
      // START is not stored and reads 0
      RegDiagCtrl: return 32'hFFFF_FF30;
      RegTedHold: return 32'hFFFF_001F;
      RegTedGear: return 32'hFFFF_1F1F;
      RegTedFreq: return 32'h0000_FFFF;
      RegAlignCtrl: return 32'hFF1F_FFF1;
      default: return '0;
    endcase
  endfunction

  function automatic logic [DataW-1:0] rw_reset(rw_reg_e reg_index);
    unique case (reg_index)
      RegDurAgc: return 32'd8192;
      RegDurEcho: return 32'd60000;
      RegDurFfe: return 32'd100000;
      RegDurNext: return 32'd60000;
      RegDurDfe: return 32'd100000;
      RegDurRefresh: return 32'd256;
      RegGroupEcHead: return 32'h0200_0907;
      RegGroupEcTail: return 32'h0200_0B09;
      RegGroupNext: return 32'h0400_0B09;
      RegGroupFfe: return 32'h0300_0C09;
      RegGroupDfe: return 32'h0300_0100;
      RegLoopStart: return 32'h0003_0303;
      RegLoopGain: return 32'h0A03_060A;
      RegGainInit: return 32'd128;
      RegAgc: return 32'h0100_0200;
      RegImpulse: return 32'h0000_0010;
      RegMseCtrl: return 32'd10;
      RegPairMap: return 32'h0000_00E4;
      RegTedCtrl: return 32'h0002_4008;
      RegTedAcquire: return 32'h0000_1000;
      RegTedHold: return 32'h2000_000F;
      RegTedGear: return 32'h2000_0602;
      RegTedFreq: return 32'h0000_2000;
      RegMseThreshEcho: return 32'd0;
      RegMseThreshFfe: return 32'd50;
      RegMseThreshNext: return 32'd8;
      RegMseThreshDfe: return 32'd8;
      RegMseThreshData: return 32'd1024;
      RegAlignCtrl: return 32'h1014_A681;
      default: return '0;
    endcase
  endfunction

  function automatic rw_image_t reset_image();
    rw_image_t image;
    for (int i = 0; i < NumRwRegs; i++) begin
      image[i] = rw_reset(rw_reg_e'(i));
    end
    return image;
  endfunction

  // Field map of the configuration copy. Reserved bits and the interrupt
  // enable are not part of it.
  // verilator lint_off UNUSEDSIGNAL
  function automatic group_cfg_t group_fields(logic [DataW-1:0] word);
    group_cfg_t group;
    group.mu_acquire = word[4:0];
    group.mu_track = word[12:8];
    group.leak = word[20:16];
    group.start_state = word[27:24];
    group.freeze = word[31];
    return group;
  endfunction

  function automatic csr_cfg_t cfg_fields(rw_image_t image);
    csr_cfg_t cfg;
    cfg = '0;
    cfg.start = image[RegCtrl][CtrlStart];
    cfg.role_master = image[RegCtrl][CtrlRoleMaster];
    cfg.ref_pair = image[RegCtrl][CtrlRefPair+:PairIdxW];
    for (int p = 0; p < NumPairs; p++) begin
      cfg.skew[p] = image[RegSkew][SkewW*p+:SkewW];
      cfg.pair_map[p] = image[RegPairMap][PairIdxW*p+:PairIdxW];
      cfg.polarity[p] = image[RegPairMap][8+p];
    end
    cfg.gain_init = image[RegGainInit][GainW-1:0];
    cfg.gain_shift = image[RegLoopGain][4:0];
    cfg.blw_shift = image[RegLoopGain][12:8];
    cfg.ted_kp_shift = image[RegLoopGain][20:16];
    cfg.ted_ki_shift = image[RegLoopGain][28:24];
    cfg.agc_high = image[RegAgc][AdcW-1:0];
    cfg.agc_low = image[RegAgc][16+:AdcW];
    cfg.clip_hold = image[RegImpulse][ClipHoldW-1:0];
    cfg.impulse_threshold = image[RegImpulse][16+:ErrW];
    cfg.mse_shift = image[RegMseCtrl][3:0];
    cfg.group[GrpEcHead] = group_fields(image[RegGroupEcHead]);
    cfg.group[GrpEcTail] = group_fields(image[RegGroupEcTail]);
    cfg.group[GrpNext] = group_fields(image[RegGroupNext]);
    cfg.group[GrpFfe] = group_fields(image[RegGroupFfe]);
    cfg.group[GrpDfe] = group_fields(image[RegGroupDfe]);
    cfg.dur_agc = image[RegDurAgc][DurW-1:0];
    cfg.dur_echo = image[RegDurEcho][DurW-1:0];
    cfg.dur_ffe = image[RegDurFfe][DurW-1:0];
    cfg.dur_next = image[RegDurNext][DurW-1:0];
    cfg.dur_dfe = image[RegDurDfe][DurW-1:0];
    cfg.dur_refresh = image[RegDurRefresh][DurW-1:0];
    cfg.start_gain = image[RegLoopStart][3:0];
    cfg.start_blw = image[RegLoopStart][11:8];
    cfg.start_ted = image[RegLoopStart][19:16];
    cfg.ted_target = image[RegTedCtrl][TedTargetW-1:0];
    cfg.ted_slew = image[RegTedCtrl][15:8];
    cfg.ted_deadband = image[RegTedCtrl][18:16];
    cfg.ted_acquire = image[RegTedAcquire][15:0];
    for (int t = 0; t < NumThresholds; t++) begin
      cfg.mse_threshold[t] = image[int'(RegMseThreshEcho)+t];
    end
    cfg.alarm_enable = image[RegAlarmCtrl][31];
    cfg.retrain_state = image[RegAlarmCtrl][19:16];
    cfg.alarm_holdoff = image[RegAlarmCtrl][15:0];
    cfg.alarm_threshold = image[RegAlarmThresh];
    cfg.diag_pair = image[RegDiagCtrl][5:4];
    cfg.diag_first_tap = image[RegDiagCtrl][15:8];
    cfg.diag_tap_length = image[RegDiagCtrl][31:16];
    cfg.ted_hold_level = image[RegTedHold][4:0];
    cfg.ted_hold_step = image[RegTedHold][31:16];
    cfg.ted_gear_kp_acq = image[RegTedGear][4:0];
    cfg.ted_gear_ki_acq = image[RegTedGear][12:8];
    cfg.ted_gear_step = image[RegTedGear][31:16];
    cfg.ted_freq_start = image[RegTedFreq][TedFreqStartW-1:0];
    cfg.align.enable = image[RegAlignCtrl][0];
    cfg.align.dwell = image[RegAlignCtrl][7:4];
    cfg.align.minus = image[RegAlignCtrl][11:8];
    cfg.align.level = image[RegAlignCtrl][15:12];
    cfg.align.plus = image[RegAlignCtrl][20:16];
    cfg.align.settle = image[RegAlignCtrl][31:24];
    return cfg;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // APB transfer phases
  logic pready_q;
  logic setup;
  logic access;
  logic complete;
  logic window_wait;

  assign setup = psel_i & ~penable_i;
  assign access = psel_i & penable_i;
  assign complete = access & pready_o;

  // Read-only words, in the order of their selects
  localparam int unsigned RoId = 0;
  localparam int unsigned RoStatus = 1;
  localparam int unsigned RoIrqStatus = 2;
  localparam int unsigned RoPga = 3;
  localparam int unsigned RoPhase = 4;
  localparam int unsigned RoAlign = 5;
  localparam int unsigned RoRestarts = 6;
  localparam int unsigned RoDiagTap = 7;
  localparam int unsigned RoDiagAmplitude = 8;
  localparam int unsigned RoDiagDistance = 9;
  localparam int unsigned RoMse = 10;
  localparam int unsigned RoCount = RoMse + NumPairs;
  localparam int unsigned RoGain = RoCount + NumPairs;
  localparam int unsigned RoSnr = RoGain + NumPairs;
  localparam int unsigned NumRoWords = RoSnr + NumPairs;

  function automatic logic [WordAddrW-1:0] ro_word(int unsigned index);
    if (index >= RoSnr) return WordSnr + WordAddrW'(index - RoSnr);
    if (index >= RoGain) return WordGain + WordAddrW'(index - RoGain);
    if (index >= RoCount) return WordCount + WordAddrW'(index - RoCount);
    if (index >= RoMse) return WordMse + WordAddrW'(index - RoMse);
    unique case (index)
      RoId: return WordId;
      RoStatus: return WordStatus;
      RoIrqStatus: return WordIrqStatus;
      RoPga: return WordPga;
      RoPhase: return WordPhase;
      RoAlign: return WordAlign;
      RoRestarts: return WordRestarts;
      RoDiagTap: return WordDiagTap;
      RoDiagAmplitude: return WordDiagAmplitude;
      default: return WordDiagDistance;
    endcase
  endfunction

  // Address decode
  logic [WordAddrW-1:0] word_addr;
  logic [NumRwRegs-1:0] rw_hit;
  logic [NumRoWords-1:0] ro_hit;
  logic irq_status_hit;
  logic mapped;
  logic addr_error;
  rw_image_t regs_q;
  logic [IrqW-1:0] irq_status_q;

  assign word_addr = paddr_i[15:2];
  assign irq_status_hit = (word_addr == WordIrqStatus);

  always_comb begin
    for (int i = 0; i < NumRwRegs; i++) begin
      rw_hit[i] = (word_addr == rw_word(rw_reg_e'(i)));
    end
    for (int i = 0; i < NumRoWords; i++) begin
      ro_hit[i] = (word_addr == ro_word(i));
    end
  end

  assign mapped = (|rw_hit) | (|ro_hit);

  // The word selects of the read mux are registered in every cycle. PADDR is
  // stable from the setup cycle to the end of the access, so the select of
  // an access cycle is that of its own address, and the read data path
  // starts at a flop instead of at PADDR. The selects have no reset, so they
  // follow a transfer that begins while lor_csr is in reset.
  logic [ NumRwRegs-1:0] rw_select_q;
  logic [NumRoWords-1:0] ro_select_q;

  always_ff @(posedge clk_i) begin
    rw_select_q <= rw_hit;
    ro_select_q <= ro_hit;
  end

  // Read-only word contents
  logic [NumRoWords-1:0][DataW-1:0] ro_data;

  always_comb begin
    ro_data = '0;
    ro_data[RoId] = IdValue;

    ro_data[RoStatus][3:0] = dp_csr_status_i.seq_state;
    ro_data[RoStatus][StatusExportReady] = dp_csr_status_i.export_ready;
    ro_data[RoStatus][StatusDpReady] = dp_csr_ready_i;
    ro_data[RoStatus][StatusDataMode] =
        (dp_csr_status_i.seq_state inside {SeqData, SeqQuiet, SeqRefresh});
    ro_data[RoStatus][StatusPhaseAcquired] = dp_csr_status_i.phase_acquired;
    ro_data[RoStatus][StatusDiagBusy] = dp_csr_status_i.diag_busy;
    ro_data[RoStatus][StatusLineBlock] = dp_csr_status_i.line_block;
    ro_data[RoStatus][StatusFreqLocked] = dp_csr_status_i.freq_locked;
    ro_data[RoStatus][StatusAlignDone] = dp_csr_status_i.align_done;
    ro_data[RoStatus][StatusMseAlarm+:NumPairs] = dp_csr_status_i.mse_alarm;

    ro_data[RoIrqStatus][IrqW-1:0] = irq_status_q;

    for (int p = 0; p < NumPairs; p++) begin
      ro_data[RoPga][8*p+:PgaW] = dp_csr_status_i.pga[p];
    end

    ro_data[RoPhase][PhaseCodeW-1:0] = dp_csr_status_i.phase_code;
    ro_data[RoPhase][PhaseLineOffset+:LineOffW] = dp_csr_status_i.line_offset;
    ro_data[RoPhase][PhaseGear+:TedGearW] = dp_csr_status_i.gear;

    ro_data[RoAlign][NumPairs*AlignW-1:0] = dp_csr_status_i.align;
    ro_data[RoRestarts] = {dp_csr_status_i.retrain_count, dp_csr_status_i.restart_count};
    ro_data[RoDiagTap][7:0] = dp_csr_status_i.diag_tap;
    ro_data[RoDiagAmplitude] = DataW'(signed'(dp_csr_status_i.diag_amplitude));
    ro_data[RoDiagDistance][DiagDistW-1:0] = dp_csr_status_i.diag_distance;

    for (int p = 0; p < NumPairs; p++) begin
      ro_data[RoMse+p] = dp_csr_status_i.mse[p];
      ro_data[RoCount+p] = {dp_csr_status_i.impulse_count[p], dp_csr_status_i.clip_count[p]};
      ro_data[RoGain+p][GainW-1:0] = dp_csr_status_i.gain[p];
      ro_data[RoSnr+p][SnrW-1:0] = dp_csr_status_i.snr[p];
    end
  end

  // Read mux, an AND-OR over one-hot selects
  logic [DataW-1:0] read_data;

  always_comb begin
    read_data = '0;
    for (int i = 0; i < NumRwRegs; i++) begin
      read_data |= regs_q[i] & {DataW{rw_select_q[i]}};
    end
    for (int i = 0; i < NumRoWords; i++) begin
      read_data |= ro_data[i] & {DataW{ro_select_q[i]}};
    end
  end

  // Coefficient window
  logic window_hit;
  logic window_refuse;
  logic window_fail;
  logic [DataW-1:0] window_rdata;

  lor_csr_window u_window (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .paddr_i(paddr_i),
      .pwrite_i(pwrite_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .transfer_start_i(psel_i && !complete),
      .ctrl_ref_pair_i(regs_q[RegCtrl][CtrlRefPair+:PairIdxW]),
      .dp_csr_ready_i(dp_csr_ready_i),
      .lms_csr_coef_rsp_i(lms_csr_coef_rsp_i),
      .csr_lms_coef_req_o(csr_lms_coef_req_o),
      .window_hit_o(window_hit),
      .window_refuse_o(window_refuse),
      .window_wait_o(window_wait),
      .window_fail_o(window_fail),
      .window_rdata_o(window_rdata)
  );

  assign addr_error = window_hit ? window_refuse : ~mapped;

  // Read data comes straight from the access cycle, so a status read returns
  // the value held in the window in which the transfer completes. The error
  // is captured in the setup cycle and again in every wait cycle, because a
  // transfer that began during reset had no setup cycle of its own. While a
  // window access waits, the captured error stays 0 until DP_READY falls, and
  // that cycle completes the transfer.
  logic pslverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
      if (complete) begin
        pslverr_q <= 1'b0;
      end else if (setup || access) begin
        pslverr_q <= addr_error;
      end
    end
  end

  assign pready_o  = pready_q & ~window_wait;
  assign prdata_o  = !(access && !pwrite_i) ? '0 : window_hit ? window_rdata : read_data;
  assign pslverr_o = pslverr_q | window_fail;

  // Register writes
  logic write;
  logic [DataW-1:0] byte_mask;

  assign write = complete & pwrite_i & ~addr_error;

  always_comb begin
    for (int b = 0; b < DataW / 8; b++) begin
      byte_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= reset_image();
    end else begin
      for (int i = 0; i < NumRwRegs; i++) begin
        if (write && rw_hit[i]) begin
          regs_q[i] <= ((regs_q[i] & ~byte_mask) | (pwdata_i & byte_mask)) & rw_mask(rw_reg_e'(i));
        end
      end
    end
  end

  // Interrupt events
  irq_events_t irq_events;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic [IrqW-1:0] irq_enable;
  logic irq_q;

  always_comb begin
    irq_events = dp_csr_irq_events_i;
    irq_events.clip = rxf_csr_clip_event_i;
  end

  assign irq_set = irq_events;

  // A set in the same cycle as a clear wins, so no event is lost
  assign irq_clear = (write && irq_status_hit) ? (pwdata_i[IrqW-1:0] & byte_mask[IrqW-1:0]) : '0;
  assign irq_enable = regs_q[RegIrqEnable][IrqW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q <= |(irq_status_q & irq_enable);
    end
  end

  assign irq_o = irq_q;

  // Diagnostics start, held until the next copy
  logic diag_start_write;
  logic diag_start_q;

  assign diag_start_write = write && rw_hit[RegDiagCtrl] && pstrb_i[0] && pwdata_i[DiagCtrlStart];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diag_start_q <= 1'b0;
    end else if (!dp_csr_ready_i) begin
      diag_start_q <= 1'b0;
    end else if (diag_start_write) begin
      diag_start_q <= 1'b1;
    end else if (tb_i.win_edge) begin
      diag_start_q <= 1'b0;
    end
  end

  // Datapath configuration copy. It follows the registers in every cycle
  // while the datapath is in reset, so the first window starts with the
  // current values.
  csr_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= cfg_fields(reset_image());
    end else if (tb_i.win_edge || !dp_csr_ready_i) begin
      cfg_q <= cfg_fields(regs_q);
      cfg_q.diag_start <= diag_start_q && dp_csr_ready_i;
    end
  end

  assign csr_all_cfg_o = cfg_q;
  assign csr_rst_soft_reset_o = regs_q[RegCtrl][CtrlSoftReset];

endmodule
