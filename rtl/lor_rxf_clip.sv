// Clip detection, clip block and clip count of one pair
module lor_rxf_clip
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic win_edge_i,
    input logic [ClipHoldW-1:0] hold_i,
    input logic [AdcW-1:0] adc_s0_i,
    output logic clip_o,
    output logic [ClipHoldW:0] block_count_o,
    output logic block_o,
    output logic [ClipCountW-1:0] count_o
);

  localparam int unsigned BlockW = ClipHoldW + 1;

  logic clip;
  logic [BlockW-1:0] block_count_q;
  logic block_q;
  logic [ClipCountW-1:0] count_q;

  assign clip = adc_s0_i == AdcW'(AdcMin) || adc_s0_i == AdcW'(AdcMax);

  // Block counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_count_q <= '0;
      block_q <= 1'b0;
    end else if (win_edge_i) begin
      if (clip) begin
        block_count_q <= BlockW'(ClipWindow) + BlockW'(hold_i);
      end else if (block_count_q != '0) begin
        block_count_q <= block_count_q - 1'b1;
      end
      block_q <= clip || block_count_q > BlockW'(1);
    end
  end

  // Saturating event count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (win_edge_i && clip && count_q != '1) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign clip_o = clip;
  assign block_count_o = block_count_q;
  assign block_o = block_q;
  assign count_o = count_q;

endmodule
