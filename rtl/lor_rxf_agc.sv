// AGC loop of the four PGA codes
//
// Each pair keeps the peak ADC magnitude over a block of 256 windows counted
// from entry into the AGC state. At the last window of a block the code steps
// down when the peak reaches the high threshold and up when it stays below the
// low one. Leaving the state drops the partial block, and a restart window
// also returns the codes to 32.
module lor_rxf_agc
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic win_edge_i,
    input logic restart_i,
    input logic enable_i,
    input logic [AdcW-1:0] high_i,
    input logic [AdcW-1:0] low_i,
    input logic [NumPairs-1:0][AdcW-1:0] adc_s0_i,
    output logic [NumPairs-1:0][PgaW-1:0] pga_o
);

  localparam int unsigned BlockW = $clog2(AgcBlockSyms);
  localparam logic [PgaW-1:0] PgaReset = PgaW'(1 << (PgaW - 1));
  localparam logic [PgaW-1:0] PgaMax = '1;

  // Block counter
  logic [BlockW-1:0] block_q;
  logic block_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
    end else if (win_edge_i) begin
      block_q <= (enable_i && !restart_i) ? block_q + 1'b1 : '0;
    end
  end

  assign block_last = block_q == BlockW'(AgcBlockSyms - 1);

  // Peak and code per pair
  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    logic [AdcW-1:0] magnitude;
    logic [AdcW-1:0] peak_q;
    logic [AdcW-1:0] peak;
    logic [PgaW-1:0] pga_q;

    // |-1024| = 1024 still fits 11 bits unsigned
    assign magnitude = adc_s0_i[p][AdcW-1] ? -adc_s0_i[p] : adc_s0_i[p];
    assign peak = (magnitude > peak_q) ? magnitude : peak_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        peak_q <= '0;
      end else if (win_edge_i) begin
        peak_q <= (enable_i && !restart_i && !block_last) ? peak : '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pga_q <= PgaReset;
      end else if (win_edge_i && restart_i) begin
        pga_q <= PgaReset;
      end else if (win_edge_i && enable_i && block_last) begin
        if (peak >= high_i) begin
          if (pga_q != '0) begin
            pga_q <= pga_q - 1'b1;
          end
        end else if (peak < low_i) begin
          if (pga_q != PgaMax) begin
            pga_q <= pga_q + 1'b1;
          end
        end
      end
    end

    assign pga_o[p] = pga_q;
  end

endmodule
