// Alignment moves in the slicers: qualify block and DFE tap move
module lor_slicer_align_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input align_move_t align_slc_move_i,
    input logic [NumPairs-1:0] slc_all_qualify_o,
    input logic [NumPairs-1:0] slc_mon_align_block_o,
    input logic [NumPairs-1:0][DfeTaps-1:0][DfeRegW-1:0] tap_q,
    input logic [NumPairs-1:0][DfeTaps-1:0] tap_wen,
    input logic [NumPairs-1:0][DfeTaps-1:0][DfeRegW-1:0] tap_wdata
);

  logic checks_off;

  lor_chk_reset_seen u_reset_seen (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_reset_o(checks_off)
  );

  localparam logic [DfeRegW-1:0] CursorTapReg = DfeRegW'(Pam2Level * (1 << DfeFracW)) << GuardW;

  // Registers after the write-back of the edge, after a move one tap earlier
  // and after a return, which takes the last tap from the move before it
  logic [NumPairs-1:0][DfeTaps-1:0][DfeRegW-1:0] written;
  logic [NumPairs-1:0][DfeTaps-1:0][DfeRegW-1:0] earlier;
  logic [NumPairs-1:0][DfeTaps-1:0][DfeRegW-1:0] returned;
  logic [NumPairs-1:0][DfeRegW-1:0] last_saved;
  logic [NumPairs-1:0] earlier_edge;
  logic [NumPairs-1:0] return_edge;

  always_comb begin
    for (int unsigned p = 0; p < NumPairs; p++) begin
      earlier_edge[p] = tb_i.win_edge && align_slc_move_i.apply[p] && !align_slc_move_i.later[p];
      return_edge[p] = tb_i.win_edge && align_slc_move_i.apply[p] &&
          align_slc_move_i.later[p] && align_slc_move_i.undo[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_saved <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPairs; p++) begin
        if (earlier_edge[p]) begin
          last_saved[p] <= written[p][DfeTaps-1];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPairs; p++) begin
      for (int unsigned k = 0; k < DfeTaps; k++) begin
        written[p][k] = tap_wen[p][k] ? tap_wdata[p][k] : tap_q[p][k];
      end
      earlier[p][0] = CursorTapReg;
      for (int unsigned k = 1; k < DfeTaps; k++) begin
        earlier[p][k] = written[p][k-1];
      end
      for (int unsigned k = 0; k < DfeTaps - 1; k++) begin
        returned[p][k] = written[p][k+1];
      end
      returned[p][DfeTaps-1] = last_saved[p];
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    a_block_qualify :
    assert property (@(posedge clk_i) disable iff (checks_off)
        align_slc_move_i.block[p] |-> !slc_all_qualify_o[p] && slc_mon_align_block_o[p]);

    a_move_earlier :
    assert property (@(posedge clk_i) disable iff (checks_off)
        earlier_edge[p] |=> tap_q[p] == $past(
        earlier[p]
    ));

    a_move_later :
    assert property (@(posedge clk_i) disable iff (checks_off)
        tb_i.win_edge && align_slc_move_i.apply[p] && align_slc_move_i.later[p] &&
        !align_slc_move_i.undo[p] |=> tap_q[p] == $past(
        written[p]
    ));

    a_move_return :
    assert property (@(posedge clk_i) disable iff (checks_off) return_edge[p] |=> tap_q[p] == $past(
        returned[p]
    ));
  end

endmodule
