// Realignment block of the slicers
module lor_slicer_realign_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input realign_t ted_slc_realign_i,
    input logic [NumPairs-1:0] slc_all_qualify_o,
    input logic slc_mon_realign_block_o
);

  // Checks start once a reset has been seen, so the unknown contents before
  // the first reset do not count
  logic checks_off;

  lor_chk_reset_seen u_reset_seen (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_reset_o(checks_off)
  );

  // Windows since the last two realignments. The block covers C + 2 to C + 44
  // of either one, and two are enough because realignments are at least
  // CrossHold + 1 windows apart.
  localparam int unsigned BlockFirst = RealignShiftDelay - RealignBlockBefore;
  localparam int unsigned BlockLast = RealignShiftDelay + RealignBlockAfter;
  localparam int unsigned SinceMax = 1023;

  int unsigned since_last_q;
  int unsigned since_prev_q;
  logic block_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_last_q <= SinceMax;
      since_prev_q <= SinceMax;
    end else if (tb_i.win_edge) begin
      if (ted_slc_realign_i.valid) begin
        since_last_q <= 1;
        since_prev_q <= (since_last_q < SinceMax) ? since_last_q + 1 : SinceMax;
      end else begin
        if (since_last_q < SinceMax) since_last_q <= since_last_q + 1;
        if (since_prev_q < SinceMax) since_prev_q <= since_prev_q + 1;
      end
    end
  end

  assign block_expected = (since_last_q >= BlockFirst && since_last_q <= BlockLast) ||
      (since_prev_q >= BlockFirst && since_prev_q <= BlockLast);

  a_block_windows :
  assert property (@(posedge clk_i) disable iff (checks_off)
      slc_mon_realign_block_o == block_expected);

  a_block_qualify :
  assert property (@(posedge clk_i) disable iff (checks_off)
      slc_mon_realign_block_o |-> slc_all_qualify_o == '0);

endmodule
