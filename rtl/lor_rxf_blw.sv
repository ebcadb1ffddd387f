// Baseline-wander loop of one pair
//
// The shifted error is clamped in slot 0, added to the 32-bit accumulator in
// slot 1, and the saturated sum and its estimate are loaded at the window
// edge. The clamp keeps the add at 34 bits for every shift from 0 to 31 and
// still saturates exactly where the full-width sum would. A restart window
// clears the accumulator and the estimate.
module lor_rxf_blw
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SlotW-1:0] slot_i,
    input logic win_edge_i,
    input logic restart_i,
    input logic enable_i,
    input logic qualify_i,
    input logic [4:0] shift_i,
    input logic [ErrW-1:0] err_i,
    output logic [BlwAccW-1:0] acc_o,
    output logic [EstW-1:0] blw_o
);

  localparam int unsigned StepW = BlwAccW + 1;
  localparam int unsigned SumW = BlwAccW + 2;
  localparam int unsigned WideW = ErrW + 32;
  localparam int unsigned EstInW = BlwAccW - BlwDropW;

  // Shift and clamp, slot 0
  logic signed [WideW-1:0] err_wide;
  logic signed [StepW-1:0] step;
  logic signed [StepW-1:0] step_q;

  assign err_wide = WideW'($signed(err_i)) <<< shift_i;

  always_comb begin
    if (err_wide > WideW'(smax(StepW))) begin
      step = StepW'(smax(StepW));
    end else if (err_wide < WideW'(smin(StepW))) begin
      step = StepW'(smin(StepW));
    end else begin
      step = StepW'(err_wide);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (slot_i == SlotW'(0)) begin
      step_q <= step;
    end
  end

  // Accumulator add, slot 1
  logic signed [BlwAccW-1:0] acc_q;
  logic signed [SumW-1:0] sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else if (slot_i == SlotW'(1)) begin
      sum_q <= SumW'(acc_q) + SumW'(step_q);
    end
  end

  // Saturate and load at the window edge
  logic signed [BlwAccW-1:0] acc_next;
  logic signed [EstInW-1:0] est_in;
  logic signed [EstW-1:0] est_next;
  logic signed [EstW-1:0] est_q;

  always_comb begin
    if (sum_q > SumW'(smax(BlwAccW))) begin
      acc_next = BlwAccW'(smax(BlwAccW));
    end else if (sum_q < SumW'(smin(BlwAccW))) begin
      acc_next = BlwAccW'(smin(BlwAccW));
    end else begin
      acc_next = BlwAccW'(sum_q);
    end

    est_in = EstInW'(acc_next >>> BlwDropW);
    if (est_in > EstInW'(smax(EstW))) begin
      est_next = EstW'(smax(EstW));
    end else if (est_in < EstInW'(smin(EstW))) begin
      est_next = EstW'(smin(EstW));
    end else begin
      est_next = EstW'(est_in);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      est_q <= '0;
    end else if (win_edge_i) begin
      if (restart_i) begin
        acc_q <= '0;
        est_q <= '0;
      end else if (enable_i && qualify_i) begin
        acc_q <= acc_next;
        est_q <= est_next;
      end
    end
  end

  assign acc_o = acc_q;
  assign blw_o = est_q;

endmodule
