// Digital gain loop of one pair
//
// The product of the error and the unreduced decision is formed in slot 0,
// resolved and shifted in slot 1, and subtracted from the 24-bit accumulator
// at the window edge with a clamp to the unsigned range. The step rounds half
// away from zero. While the sequencer is idle, and at the end of a restart
// window, the accumulator reloads the programmed initial gain instead.
module lor_rxf_gain
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SlotW-1:0] slot_i,
    input logic win_edge_i,
    input logic idle_i,
    input logic restart_i,
    input logic enable_i,
    input logic qualify_i,
    input logic [GainW-1:0] init_i,
    input logic [4:0] shift_i,
    input logic [ErrW-1:0] err_i,
    input logic [SoftW-1:0] unreduced_i,
    output logic [GainAccW-1:0] acc_o,
    output logic [JuncGainW-1:0] junc_gain_o,
    output logic [GainW-1:0] gain_o
);

  localparam int unsigned ProdW = ErrW + SoftW;
  localparam int unsigned DiffW = ProdW + 1;
  // GAIN_INIT reset value, used until the first idle window reloads the register
  localparam logic [GainW-1:0] InitReset = GainW'(128);

  // Error times decision, slot 0
  logic [ProdW-1:0] prod_sum;
  logic [ProdW-1:0] prod_carry;
  logic [ProdW-1:0] prod_sum_q;
  logic [ProdW-1:0] prod_carry_q;

  lor_booth_mul #(
      .AW(ErrW),
      .BW(SoftW)
  ) u_err_mul (
      .a_i(err_i),
      .b_i(unreduced_i),
      .sum_o(prod_sum),
      .carry_o(prod_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_sum_q   <= '0;
      prod_carry_q <= '0;
    end else if (slot_i == SlotW'(0)) begin
      prod_sum_q   <= prod_sum;
      prod_carry_q <= prod_carry;
    end
  end

  // Resolve and shift, slot 1
  logic signed [ProdW-1:0] prod;
  logic signed [ProdW:0] prod_wide;
  logic [ProdW:0] below_half;
  logic half_bit;
  logic round_up;
  logic signed [ProdW-1:0] step_q;
  logic round_q;

  assign prod = prod_sum_q + prod_carry_q;
  assign prod_wide = (ProdW + 1)'(prod);

  // We find the rounding carry from the dropped bits and add it at the
  // window edge as a carry-in, so slot 1 keeps a single carry chain. A
  // negative value needs a set bit below the half bit to round up.
  always_comb begin
    half_bit   = 1'b0;
    below_half = '0;
    if (shift_i != '0) begin
      if (shift_i > 5'(ProdW)) begin
        half_bit   = prod[ProdW-1];
        below_half = prod_wide;
      end else begin
        half_bit   = prod_wide[shift_i-1'b1];
        below_half = prod_wide & (((ProdW + 1)'(1) << (shift_i - 1'b1)) - 1'b1);
      end
    end
    round_up = half_bit && (!prod[ProdW-1] || (|below_half));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q  <= '0;
      round_q <= 1'b0;
    end else if (slot_i == SlotW'(1)) begin
      step_q  <= prod >>> shift_i;
      round_q <= round_up;
    end
  end

  // Accumulate and clamp at the window edge
  logic [GainAccW-1:0] acc_q;
  logic signed [DiffW-1:0] diff;
  logic [GainAccW-1:0] acc_next;

  // Subtract step and rounding carry
  assign diff = $signed({{(DiffW - GainAccW) {1'b0}}, acc_q}) + ~DiffW'(step_q) + DiffW'(!round_q);

  always_comb begin
    if (diff[DiffW-1]) begin
      acc_next = '0;
    end else if (|diff[DiffW-2:GainAccW]) begin
      acc_next = '1;
    end else begin
      acc_next = GainAccW'(diff);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= {InitReset, GainFracW'(0)};
    end else if (win_edge_i) begin
      if (idle_i || restart_i) begin
        acc_q <= {init_i, GainFracW'(0)};
      end else if (enable_i && qualify_i) begin
        acc_q <= acc_next;
      end
    end
  end

  assign acc_o = acc_q;
  assign junc_gain_o = acc_q[GainAccW-1:JuncGainDrop];
  assign gain_o = acc_q[GainAccW-1:GainFracW];

endmodule
