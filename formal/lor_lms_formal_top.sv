// Formal harness of the lor_lms proofs: free operands, requests held as lor_csr holds them
module lor_lms_formal_top
  import lor_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset, the flops use it asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input csr_cfg_t cfg_i,
    input group_ctrl_t [NumGroups-1:0] seq_lms_group_i,
    input logic seq_lms_restart_i,
    input realign_t ted_lms_realign_i,
    input align_move_t align_lms_move_i,
    input logic [NumPairs-1:0][GainW-1:0] rxf_lms_gain_i,
    input logic [NumPairs-1:0][TxLineDepth-1:0][TxW-1:0] afe_lms_txline_s0_i,
    input logic [NumPairs-1:0][FfeLineDepth-1:0][FfeInW-1:0] ffe_lms_xline_s6_i,
    input slicer_out_t [NumPairs-1:0] slc_lms_out_s9_i,
    input logic [NumPairs-1:0] slc_lms_qualify_i,
    input logic [NumPairs-1:0][DfeTaps-1:0] slc_lms_dec_hist_s9_i,
    input logic [NumPairs-1:0][EcLmsLanes-1:0][CoefW-1:0] ec_lms_coef_i,
    input logic [NumNext-1:0][LmsLanesPerNext-1:0][CoefW-1:0] nx_lms_coef_i,
    input logic [NumPairs-1:0][FfeLmsLanes-1:0][CoefW-1:0] ffe_lms_coef_i,
    input logic [DfeLmsLanes-1:0][CoefW-1:0] slc_lms_coef_i,
    input coef_req_t csr_lms_coef_req_i
);

  // Start in reset
  // The initial value is the usual way to pin the first state of a proof
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Time base, as the AFE interface builds it
  logic [SlotW-1:0] slot_q;
  logic [PhaseW-1:0] phase_q;
  logic run_q;
  timebase_t tb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '0;
      phase_q <= PhaseW'(SymsPerRound - 1);
      run_q   <= 1'b0;
    end else begin
      slot_q <= (slot_q == SlotW'(SlotsPerSym - 1)) ? '0 : slot_q + 1'b1;
      if (slot_q == SlotW'(SlotsPerSym - 1)) begin
        phase_q <= phase_q + 1'b1;
        run_q   <= 1'b1;
      end
    end
  end

  assign tb.run = run_q;
  assign tb.win_edge = slot_q == SlotW'(SlotsPerSym - 1);
  assign tb.slot = slot_q;
  assign tb.phase = phase_q;

  // Time base invariants, which induction must be told
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (slot_q != 2'd3);
      assert (run_q || phase_q == PhaseW'(SymsPerRound - 1));
    end
  end

  // Requests as lor_csr holds them: stable from the first cycle to done
  coef_rsp_t rsp;
  coef_req_t req_q;
  logic held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q  <= '0;
      held_q <= 1'b0;
    end else begin
      req_q  <= csr_lms_coef_req_i;
      held_q <= csr_lms_coef_req_i.req && !rsp.done;
    end
  end

  always @(*) begin
    if (rst_ni && held_q) begin
      assume (csr_lms_coef_req_i == req_q);
    end
  end

  // The checkers watch the write ports inside lor_lms
  /* verilator lint_off PINCONNECTEMPTY */
  lor_lms u_lms (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tb_i(tb),
      .cfg_i(cfg_i),
      .seq_lms_group_i(seq_lms_group_i),
      .seq_lms_restart_i(seq_lms_restart_i),
      .ted_lms_realign_i(ted_lms_realign_i),
      .align_lms_move_i(align_lms_move_i),
      .rxf_lms_gain_i(rxf_lms_gain_i),
      .afe_lms_txline_s0_i(afe_lms_txline_s0_i),
      .ffe_lms_xline_s6_i(ffe_lms_xline_s6_i),
      .slc_lms_out_s9_i(slc_lms_out_s9_i),
      .slc_lms_qualify_i(slc_lms_qualify_i),
      .slc_lms_dec_hist_s9_i(slc_lms_dec_hist_s9_i),
      .ec_lms_coef_i(ec_lms_coef_i),
      .lms_ec_coef_o(),
      .lms_ec_wen_o(),
      .nx_lms_coef_i(nx_lms_coef_i),
      .lms_nx_coef_o(),
      .lms_nx_wen_o(),
      .ffe_lms_coef_i(ffe_lms_coef_i),
      .lms_ffe_coef_o(),
      .lms_ffe_wen_o(),
      .slc_lms_coef_i(slc_lms_coef_i),
      .lms_slc_coef_o(),
      .lms_slc_wen_o(),
      .csr_lms_coef_req_i(csr_lms_coef_req_i),
      .lms_csr_coef_rsp_o(rsp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
