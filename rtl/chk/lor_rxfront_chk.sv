// Checker for lor_rxfront
module lor_rxfront_chk
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t tb_i,
    input logic idle_i,
    input logic restart_i,
    input logic [GainW-1:0] gain_init_i,
    input loop_ctrl_t loop_i,
    input logic [NumPairs-1:0] qualify_i,
    input logic [NumPairs-1:0] clip_i,
    input logic [NumPairs-1:0][ClipHoldW:0] clip_block_count_i,
    input logic [NumPairs-1:0] clip_block_i,
    input logic [NumPairs-1:0][ClipCountW-1:0] clip_count_i,
    input logic clip_event_i,
    input logic [NumPairs-1:0][GainAccW-1:0] gain_acc_i,
    input logic [NumPairs-1:0][BlwAccW-1:0] blw_acc_i,
    input logic [NumPairs-1:0][PgaW-1:0] pga_i,
    input logic [NumPairs-1:0][FfeInW-1:0] ffe_x_i
);

  localparam int unsigned MaxBlock = ClipWindow + (1 << ClipHoldW) - 1;

  // Checks start with the first reset, because the state and the reset
  // synchronizer hold random values before it
  logic in_reset;
  logic active;

  lor_chk_reset_seen u_reset_seen (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_reset_o(in_reset)
  );

  assign active = !in_reset;

  // Clip interrupt pulse
  a_event_slot0 :
  assert property (@(posedge clk_i) disable iff (!active) clip_event_i |-> tb_i.slot == '0);

  a_event_source :
  assert property (@(posedge clk_i) disable iff (!active)
      tb_i.win_edge && (|clip_i) |=> clip_event_i);

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    // Clip block and count
    a_block_matches_count :
    assert property (@(posedge clk_i) disable iff (!active)
        clip_block_i[p] == (clip_block_count_i[p] != '0));

    a_block_range :
    assert property (@(posedge clk_i) disable iff (!active)
        clip_block_count_i[p] <= (ClipHoldW + 1)'(MaxBlock));

    a_block_reload :
    assert property (@(posedge clk_i) disable iff (!active)
        tb_i.win_edge && clip_i[p] |=> clip_block_count_i[p] >= (ClipHoldW + 1)'(ClipWindow));

    a_count_monotonic :
    assert property (@(posedge clk_i) disable iff (!active) clip_count_i[p] >= $past(
        clip_count_i[p]
    ));

    a_count_step :
    assert property (@(posedge clk_i) disable iff (!active)
        tb_i.win_edge && clip_i[p] && clip_count_i[p] != '1
        |=> clip_count_i[p] == $past(
        clip_count_i[p]
    ) + 1'b1);

    // Loop states move only when their enables allow
    a_gain_hold :
    assert property (@(posedge clk_i) disable iff (!active)
        !(tb_i.win_edge && (idle_i || restart_i || (loop_i.gain && qualify_i[p])))
        |=> $stable(
        gain_acc_i[p]
    ));

    a_blw_hold :
    assert property (@(posedge clk_i) disable iff (!active)
        !(tb_i.win_edge && (restart_i || (loop_i.blw && qualify_i[p]))) |=> $stable(
        blw_acc_i[p]
    ));

    a_pga_hold :
    assert property (@(posedge clk_i) disable iff (!active)
        !(tb_i.win_edge && (restart_i || loop_i.agc)) |=> $stable(
        pga_i[p]
    ));

    a_pga_step :
    assert property (@(posedge clk_i) disable iff (!active)
        tb_i.win_edge && !restart_i |=> pga_i[p] == $past(
        pga_i[p]
    ) || pga_i[p] == $past(
        pga_i[p]
    ) + 1'b1 || pga_i[p] == $past(
        pga_i[p]
    ) - 1'b1);

    // Restart clear
    a_restart_clear :
    assert property (@(posedge clk_i) disable iff (!active)
        tb_i.win_edge && restart_i
        |=> pga_i[p] == PgaW'(32) && blw_acc_i[p] == '0
        && gain_acc_i[p] == {$past(
        gain_init_i
    ), GainFracW'(0)});

    // FFE input changes only at the window edge
    a_ffe_x_hold :
    assert property (@(posedge clk_i) disable iff (!active) !tb_i.win_edge |=> $stable(ffe_x_i[p]));
  end

endmodule
