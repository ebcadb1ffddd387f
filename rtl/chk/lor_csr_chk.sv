// Register block checker
// The reset both disables the assertions and clears the flops asynchronously
// verilator lint_off SYNCASYNCNET
module lor_csr_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [15:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [31:0] prdata_o,
    input logic pready_o,
    input logic pready_q,
    input logic pslverr_o,
    input logic irq_o,
    input timebase_t tb_i,
    input logic dp_csr_ready_i,
    input csr_status_t dp_csr_status_i,
    input csr_cfg_t csr_all_cfg_o,
    input coef_req_t csr_lms_coef_req_o,
    input coef_rsp_t lms_csr_coef_rsp_i,
    input logic [IrqW-1:0] irq_status_q,
    input logic [IrqW-1:0] irq_set,
    input logic [IrqW-1:0] irq_clear,
    input logic [IrqW-1:0] irq_enable
);

  // Checks start once a reset has been seen, so the unknown contents before
  // the first reset do not count
  logic reset_seen_q;
  logic checks_off;

  initial reset_seen_q = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
  end

  assign checks_off = !rst_ni || !reset_seen_q;

  logic access;

  assign access = psel_i & penable_i;

  // APB4 protocol
  a_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (checks_off) penable_i |-> psel_i);

  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (checks_off) access |-> $past(
      psel_i && (!penable_i || !pready_o)
  ));

  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (checks_off) (psel_i && !penable_i) |=> access);

  a_stable_during_access :
  assert property (@(posedge clk_i) disable iff (checks_off) access |-> $stable(
      {paddr_i, pwrite_i, pwdata_i, pstrb_i}
  ));

  a_held_while_waiting :
  assert property (@(posedge clk_i) disable iff (checks_off) (access && !pready_o) |=> access);

  // Evaluated in reset on purpose
  a_ready_low_in_reset :
  assert property (@(posedge clk_i) (!rst_ni && reset_seen_q) |-> !pready_o);

  // Out of reset only a held window access lowers PREADY
  a_ready_low_only_for_window :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (pready_q && !pready_o) |-> (access && csr_lms_coef_req_o.req));

  a_error_in_last_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off) pslverr_o |-> (access && pready_o));

  a_read_data_only_on_read :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !(access && !pwrite_i) |-> prdata_o == '0);

  // Coefficient window handshake
  logic req;
  logic done;

  assign req  = csr_lms_coef_req_o.req;
  assign done = lms_csr_coef_rsp_i.done;

  a_req_held_until_done :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (req && !done && dp_csr_ready_i) |=> req && $stable(
      {csr_lms_coef_req_o.write, csr_lms_coef_req_o.index, csr_lms_coef_req_o.wdata}
  ));

  a_req_gap_after_done :
  assert property (@(posedge clk_i) disable iff (checks_off) (req && done) |=> !req);

  a_done_needs_req :
  assert property (@(posedge clk_i) disable iff (checks_off) done |-> req);

  a_req_inside_access :
  assert property (@(posedge clk_i) disable iff (checks_off) req |-> (access && paddr_i[15]));

  a_req_matches_transfer :
  assert property (@(posedge clk_i) disable iff (checks_off)
      req |-> (csr_lms_coef_req_o.index == paddr_i[14:2] && csr_lms_coef_req_o.write == pwrite_i &&
      (!pwrite_i || csr_lms_coef_req_o.wdata == pwdata_i)));

  a_req_waits :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (req && !done && dp_csr_ready_i) |-> !pready_o);

  a_done_completes :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (req && done) |-> (pready_o && pslverr_o == lms_csr_coef_rsp_i.err));

  a_window_write_full_word :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (req && csr_lms_coef_req_o.write) |-> pstrb_i == 4'hF);

  a_req_dropped_in_datapath_reset :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (req && !dp_csr_ready_i) |-> (pready_o && pslverr_o) ##1 !req);

  // Interrupt status, set wins over a clear
  for (genvar b = 0; b < IrqW; b++) begin : g_irq
    a_set :
    assert property (@(posedge clk_i) disable iff (checks_off) irq_set[b] |=> irq_status_q[b]);

    a_clear :
    assert property (@(posedge clk_i) disable iff (checks_off)
        (irq_clear[b] && !irq_set[b]) |=> !irq_status_q[b]);

    a_keep :
    assert property (@(posedge clk_i) disable iff (checks_off)
        (!irq_clear[b] && !irq_set[b]) |=> $stable(
        irq_status_q[b]
    ));
  end

  a_irq_level :
  assert property (@(posedge clk_i) disable iff (checks_off) 1'b1 |=> irq_o == $past(
      |(irq_status_q & irq_enable)
  ));

  a_clear_needs_write :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (|irq_clear) |-> (access && pready_o && pwrite_i && paddr_i[15:2] == 14'h0003));

  // Configuration copy moves only at a window edge while the datapath runs
  a_cfg_at_window_edge :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (dp_csr_ready_i && !tb_i.win_edge) |=> $stable(
      csr_all_cfg_o
  ));

  // Line range, gear and alignment read-back
  logic status_read;

  assign status_read = access && pready_o && !pwrite_i;

  a_status_timing_bits :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (status_read && paddr_i[15:2] == 14'h0002) |->
      prdata_o[11:9] == {dp_csr_status_i.align_done, dp_csr_status_i.freq_locked,
                         dp_csr_status_i.line_block});

  a_phase_fields :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (status_read && paddr_i[15:2] == 14'h0029) |->
      (prdata_o[18:16] == dp_csr_status_i.line_offset &&
      prdata_o[27:24] == dp_csr_status_i.gear && prdata_o[15:10] == '0 &&
      prdata_o[23:19] == '0 && prdata_o[31:28] == '0));

  a_align_fields :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (status_read && paddr_i[15:2] == 14'h0043) |->
      prdata_o == 32'(dp_csr_status_i.align));

endmodule
