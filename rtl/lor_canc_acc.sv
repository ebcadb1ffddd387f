// Canceller symbol accumulator and output saturation.
//
// The accumulator adds the three slot sums of a window, restarting on the
// sum that carries slot 0. The finished total is scaled, saturated to the
// estimate width and then passes two window-edge registers, so the estimate
// of window n is held in window n + 4.
module lor_canc_acc
  import lor_pkg::*;
#(
    parameter int unsigned InW = 32,
    parameter int unsigned AccW = 34,
    parameter int unsigned OutShift = 0,
    parameter int unsigned FirstSlot = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SlotsPerSym-1:0] slot_onehot_i,
    input logic win_edge_i,
    input logic valid_i,
    input logic [InW-1:0] sum_i,
    output logic [EstW-1:0] est_s4_o
);

  localparam int unsigned ScaledW = AccW + OutShift;

  logic first;
  logic [AccW-1:0] term;
  logic [AccW-1:0] acc_q;
  logic filled_q;

  assign first = slot_onehot_i[FirstSlot];
  assign term  = AccW'($signed(sum_i));

  // Three-slot sum. The accumulator has no reset and valid_i stays off its
  // add, which is the critical path. Instead the total is taken only after a
  // restart on valid tree data.
  always_ff @(posedge clk_i) begin
    if (first) begin
      acc_q <= term;
    end else begin
      acc_q <= acc_q + term;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= 1'b0;
    end else if (first && valid_i) begin
      filled_q <= 1'b1;
    end
  end

  // Scale and saturate
  logic signed [ScaledW-1:0] scaled;
  logic [EstW-1:0] saturated;

  assign scaled = ScaledW'($signed(acc_q)) <<< OutShift;

  always_comb begin
    if (scaled > ScaledW'(smax(EstW))) begin
      saturated = EstW'(smax(EstW));
    end else if (scaled < ScaledW'(smin(EstW))) begin
      saturated = EstW'(smin(EstW));
    end else begin
      saturated = scaled[EstW-1:0];
    end
  end

  // Output registers
  logic [EstW-1:0] total_q;
  logic [EstW-1:0] est_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q  <= '0;
      est_s3   <= '0;
      est_s4_o <= '0;
    end else begin
      if (first && filled_q) begin
        total_q <= saturated;
      end
      if (win_edge_i) begin
        est_s3   <= total_q;
        est_s4_o <= est_s3;
      end
    end
  end

endmodule
