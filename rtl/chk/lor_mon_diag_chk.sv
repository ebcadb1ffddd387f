// Cable diagnostics checker
// The reset both disables the assertions and clears the flops asynchronously
// verilator lint_off SYNCASYNCNET
module lor_mon_diag_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    input logic signed [LineOffW-1:0] afe_mon_line_offset_i,
    input logic mon_csr_diag_busy_o,
    input logic [7:0] mon_csr_diag_tap_o,
    input logic [DiagAmpW-1:0] mon_csr_diag_amplitude_o,
    input logic [DiagDistW-1:0] mon_csr_diag_distance_o,
    input logic mon_csr_diag_done_o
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

  localparam int unsigned MaxBusyWindows = SymsPerRound * (EcLmsLanes + 1) + 1;

  logic window_load;

  assign window_load = tb_i.win_edge & tb_i.run;

  // Busy windows counted apart from the unit
  int unsigned busy_windows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_windows_q <= 0;
    end else if (window_load) begin
      busy_windows_q <= mon_csr_diag_busy_o ? busy_windows_q + 1 : 0;
    end
  end

  a_busy_bounded :
  assert property (@(posedge clk_i) disable iff (checks_off) busy_windows_q <= MaxBusyWindows);

  a_busy_at_window_edge :
  assert property (@(posedge clk_i) disable iff (checks_off) !window_load |=> $stable(
      mon_csr_diag_busy_o
  ));

  a_start_sets_busy :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (window_load && cfg_i.diag_start && !mon_csr_diag_busy_o) |=> mon_csr_diag_busy_o);

  // Done ends busy and is the only moment results change
  a_done_ends_busy :
  assert property (@(posedge clk_i) disable iff (checks_off) mon_csr_diag_done_o |-> $past(
      mon_csr_diag_busy_o
  ) && !mon_csr_diag_busy_o);

  a_busy_falls_with_done :
  assert property (@(posedge clk_i) disable iff (checks_off) $fell(
      mon_csr_diag_busy_o
  ) |-> mon_csr_diag_done_o);

  a_done_one_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off)
      mon_csr_diag_done_o |=> !mon_csr_diag_done_o);

  a_results_stable :
  assert property (@(posedge clk_i) disable iff (checks_off) !mon_csr_diag_done_o |-> $stable(
      mon_csr_diag_tap_o
  ) && $stable(
      mon_csr_diag_amplitude_o
  ) && $stable(
      mon_csr_diag_distance_o
  ));

  // A reported tap exists and its amplitude is on the head scale
  a_tap_in_range :
  assert property (@(posedge clk_i) disable iff (checks_off)
      mon_csr_diag_done_o && mon_csr_diag_amplitude_o != '0 |->
      int'(mon_csr_diag_tap_o) < EcTaps);

  a_tail_scale :
  assert property (@(posedge clk_i) disable iff (checks_off)
      mon_csr_diag_done_o && int'(mon_csr_diag_tap_o) >= EcHeadTaps |->
      mon_csr_diag_amplitude_o[EcTailShift-1:0] == '0);

  // Distance from the nominal tap 0, with the line offset and tap length of
  // the start window
  longint offset_q;
  longint length_q;
  longint distance_tap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= 0;
      length_q <= 0;
    end else if (window_load && cfg_i.diag_start && !mon_csr_diag_busy_o) begin
      offset_q <= longint'(afe_mon_line_offset_i);
      length_q <= longint'(cfg_i.diag_tap_length);
    end
  end

  assign distance_tap = longint'(mon_csr_diag_tap_o) + offset_q;

  a_distance :
  assert property (@(posedge clk_i) disable iff (checks_off)
      mon_csr_diag_done_o |->
      longint'(mon_csr_diag_distance_o) ==
      (((distance_tap < 0) ? 0 : distance_tap) * length_q) % (longint'(1) <<< DiagDistW));

endmodule
