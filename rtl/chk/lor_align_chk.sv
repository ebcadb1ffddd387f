// Alignment unit invariants
module lor_align_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    input logic seq_align_restart_i,
    input logic [NumPairs-1:0] decide,
    input align_status_t align_all_status_o,
    input align_move_t align_all_move_o
);

  logic checks_off;

  lor_chk_reset_seen u_reset_seen (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_reset_o(checks_off)
  );

  logic window_load;
  logic restart_edge;

  assign window_load  = tb_i.run && tb_i.win_edge;
  assign restart_edge = window_load && seq_align_restart_i;

  // Status and moves change at window edges only
  a_status_stable :
  assert property (@(posedge clk_i) disable iff (checks_off) !window_load |=> $stable(
      align_all_status_o
  ) && $stable(
      align_all_move_o
  ));

  a_done_kept :
  assert property (@(posedge clk_i) disable iff (checks_off)
      align_all_status_o.done && !restart_edge |=> align_all_status_o.done);

  a_restart_clears :
  assert property (@(posedge clk_i) disable iff (checks_off)
      restart_edge |=> align_all_status_o == '0);

  // The check stops once the choice is final
  a_no_decision_done :
  assert property (@(posedge clk_i) disable iff (checks_off)
      align_all_status_o.done |-> decide == '0);

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    logic signed [AlignW-1:0] align;

    assign align = $signed(align_all_status_o.pair[p]);

    a_range :
    assert property (@(posedge clk_i) disable iff (checks_off)
        align_all_status_o.pair[p] != AlignW'(2));

    // Every move of a pair falls inside its own block
    a_apply_blocked :
    assert property (@(posedge clk_i) disable iff (checks_off)
        align_all_move_o.apply[p] |-> align_all_move_o.block[p]);

    a_never_reference :
    assert property (@(posedge clk_i) disable iff (checks_off)
        decide[p] |-> cfg_i.ref_pair != PairIdxW'(p));

    // One step at the edge of an applied move, in its direction
    logic step_q;
    logic signed [AlignW-1:0] stepped_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_q <= 1'b0;
        stepped_q <= '0;
      end else begin
        step_q <= window_load && !seq_align_restart_i && align_all_move_o.apply[p];
        stepped_q <= align_all_move_o.later[p] ? align + 2'sd1 : align - 2'sd1;
      end
    end

    a_step :
    assert property (@(posedge clk_i) disable iff (checks_off) step_q |-> align == stepped_q);

    a_hold :
    assert property (@(posedge clk_i) disable iff (checks_off)
        window_load && !seq_align_restart_i && !align_all_move_o.apply[p] |=> $stable(
        align_all_status_o.pair[p]
    ));
  end

endmodule
