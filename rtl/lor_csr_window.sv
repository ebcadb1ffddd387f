// Coefficient window decode and request to lor_lms
module lor_csr_window
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The byte offset is ignored
    input logic [15:0] paddr_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic transfer_start_i,
    input logic [PairIdxW-1:0] ctrl_ref_pair_i,
    input logic dp_csr_ready_i,
    input coef_rsp_t lms_csr_coef_rsp_i,
    output coef_req_t csr_lms_coef_req_o,
    output logic window_hit_o,
    output logic window_refuse_o,
    output logic window_wait_o,
    output logic window_fail_o,
    output logic [31:0] window_rdata_o
);

  localparam int unsigned WindowBit = 15;
  localparam int unsigned EchoTapW = 8;
  localparam int unsigned NextTapW = 6;
  localparam int unsigned NextNumW = 4;
  localparam int unsigned DfeTapW = 5;

  // Block bounds in words from 0x8000
  localparam logic [CoefIndexW-1:0] NextBase = 13'h400;
  localparam logic [CoefIndexW-1:0] FfeBase = 13'h800;
  localparam logic [CoefIndexW-1:0] DfeBase = 13'h840;
  localparam logic [CoefIndexW-1:0] DfeEnd = 13'h8C0;

  logic [CoefIndexW-1:0] index;
  logic echo_valid;
  logic next_valid;
  logic ffe_valid;
  logic dfe_valid;
  logic index_valid;
  logic strobe_valid;

  assign index = paddr_i[WindowBit-1:2];

  // Block decode. The DFE base is a multiple of 32 words, so the tap is in the
  // low index bits.
  assign echo_valid = (index < NextBase) && (index[EchoTapW-1:0] < EchoTapW'(EcTaps));
  assign next_valid = (index >= NextBase) && (index < FfeBase) &&
      (index[NextTapW+:NextNumW] < NextNumW'(NumNext)) &&
      (index[NextTapW-1:0] < NextTapW'(NextTaps));
  assign ffe_valid = (index >= FfeBase) && (index < DfeBase);
  assign dfe_valid = (index >= DfeBase) && (index < DfeEnd) &&
      (index[DfeTapW-1:0] < DfeTapW'(DfeTaps));
  assign index_valid = echo_valid | next_valid | ffe_valid | dfe_valid;

  // A tap register has no byte lanes, so a window write must carry the whole word
  assign strobe_valid = !pwrite_i || (pstrb_i == 4'hF);

  assign window_hit_o = paddr_i[WindowBit];
  assign window_refuse_o = !(index_valid && strobe_valid && dp_csr_ready_i);

  // Held request. No register write completes between the issue cycle and
  // the end of the transfer, so the REF_PAIR taken here is that of cycle A.
  logic req_q;
  logic write_q;
  logic [PairIdxW-1:0] ref_pair_q;
  logic [CoefIndexW-1:0] index_q;
  logic [31:0] wdata_q;
  logic issue;
  logic finish;

  assign issue  = transfer_start_i && window_hit_o && !window_refuse_o && !req_q;
  assign finish = req_q && (lms_csr_coef_rsp_i.done || !dp_csr_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
    end else if (issue) begin
      req_q <= 1'b1;
    end else if (finish) begin
      req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      ref_pair_q <= '0;
      index_q <= '0;
      wdata_q <= '0;
    end else if (issue) begin
      write_q <= pwrite_i;
      ref_pair_q <= ctrl_ref_pair_i;
      index_q <= index;
      wdata_q <= pwdata_i;
    end
  end

  assign csr_lms_coef_req_o.req = req_q;
  assign csr_lms_coef_req_o.write = write_q;
  assign csr_lms_coef_req_o.ref_pair = ref_pair_q;
  assign csr_lms_coef_req_o.index = index_q;
  assign csr_lms_coef_req_o.wdata = wdata_q;

  // lor_lms is in reset once DP_READY is low, so its done never comes and we
  // end the transfer with an error instead of waiting.
  assign window_wait_o = req_q && !finish;
  assign window_fail_o = req_q &&
      (!dp_csr_ready_i || (lms_csr_coef_rsp_i.done && lms_csr_coef_rsp_i.err));
  assign window_rdata_o = (finish && !window_fail_o && !write_q) ? lms_csr_coef_rsp_i.rdata : '0;

endmodule
