// Error monitor
//
// Each pair keeps a 40-bit leaky sum of its squared slicer error and a
// saturating count of impulse errors. The square is formed in slot 0, the sum
// is reduced and its low half added in slot 1, and the high half is added at
// the window edge, so no stage carries more than a 21-bit add. The MSE status
// is a decode of the held sum, and the SNR follows it one window later through
// a leading-one detector and two log tables. Errors held while a realignment
// or the pair's own alignment move blocks the qualify are left out of both the
// sum and the impulse count.
module lor_mon
  import lor_pkg::*;
  import lor_mon_log_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the MSE fields and the errors are used here
    input timebase_t tb_i,
    input csr_cfg_t cfg_i,
    input loop_ctrl_t seq_mon_loop_i,
    input slicer_out_t [NumPairs-1:0] slc_mon_out_s9_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic slc_mon_realign_block_i,
    input logic [NumPairs-1:0] slc_mon_align_block_i,
    input logic [NumPairs-1:0][EcLmsLanes-1:0][CoefW-1:0] ec_mon_coef_i,
    input logic signed [LineOffW-1:0] afe_mon_line_offset_i,
    output logic [NumPairs-1:0][31:0] mon_csr_mse_o,
    output logic [NumPairs-1:0][ClipCountW-1:0] mon_csr_impulse_count_o,
    output logic [NumPairs-1:0][SnrW-1:0] mon_csr_snr_o,
    output logic mon_csr_diag_busy_o,
    output logic [7:0] mon_csr_diag_tap_o,
    output logic [DiagAmpW-1:0] mon_csr_diag_amplitude_o,
    output logic [DiagDistW-1:0] mon_csr_diag_distance_o,
    output irq_events_t mon_csr_irq_o
);

  // The sum is worked one bit wider than the register to see the overflow,
  // and the square is formed in that width so its carry-save rows add up
  // modulo 2^41 without a separate carry fix.
  localparam int unsigned SumW = MseAccW + 1;
  localparam int unsigned LowW = 21;
  localparam int unsigned HighW = SumW - LowW;
  localparam int unsigned SquareAW = SumW - ErrW;
  localparam int unsigned MseW = 32;

  logic window_load;
  logic square_load;
  logic low_load;

  assign window_load = tb_i.win_edge & tb_i.run;
  assign square_load = tb_i.run & (tb_i.slot == 2'd0);
  assign low_load = tb_i.run & (tb_i.slot == 2'd1);

  logic [NumPairs-1:0] impulse_seen;

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    logic signed [ErrW-1:0] err;
    logic update;
    logic [MseAccW-1:0] acc_q;

    assign err = slc_mon_out_s9_i[p].err;
    assign update = seq_mon_loop_i.mse & slc_mon_out_s9_i[p].valid & ~slc_mon_realign_block_i &
        ~slc_mon_align_block_i[p];

    // Squared error and leak term
    logic [SumW-1:0] square_sum;
    logic [SumW-1:0] square_carry;
    logic [SumW-1:0] square_sum_q;
    logic [SumW-1:0] square_carry_q;
    logic [MseAccW-1:0] leak_q;

    lor_booth_mul #(
        .AW(SquareAW),
        .BW(ErrW)
    ) u_square (
        .a_i(SquareAW'(err)),
        .b_i(err),
        .sum_o(square_sum),
        .carry_o(square_carry)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        square_sum_q <= '0;
        square_carry_q <= '0;
        leak_q <= '0;
      end else if (square_load) begin
        square_sum_q <= square_sum;
        square_carry_q <= square_carry;
        leak_q <= acc_q >> cfg_i.mse_shift;
      end
    end

    // Carry-save reduction of acc - leak + square. The +1 of the negated leak
    // goes into the free low bit of the first carry row.
    logic [SumW-1:0] row_acc;
    logic [SumW-1:0] row_leak;
    logic [SumW-1:0] first_sum;
    logic [SumW-1:0] first_carry;
    logic [SumW-1:0] second_sum;
    logic [SumW-1:0] second_carry;
    logic [  LowW:0] low_add;

    assign row_acc = SumW'(acc_q);
    assign row_leak = ~SumW'(leak_q);
    assign first_sum = row_acc ^ row_leak ^ square_sum_q;
    assign first_carry = {
      (row_acc[SumW-2:0] & row_leak[SumW-2:0]) |
      (row_acc[SumW-2:0] & square_sum_q[SumW-2:0]) |
      (row_leak[SumW-2:0] & square_sum_q[SumW-2:0]),
      1'b1
    };
    assign second_sum = first_sum ^ first_carry ^ square_carry_q;
    assign second_carry = {
      (first_sum[SumW-2:0] & first_carry[SumW-2:0]) |
      (first_sum[SumW-2:0] & square_carry_q[SumW-2:0]) |
      (first_carry[SumW-2:0] & square_carry_q[SumW-2:0]),
      1'b0
    };
    assign low_add = {1'b0, second_sum[LowW-1:0]} + {1'b0, second_carry[LowW-1:0]};

    // Split add
    logic [LowW-1:0] low_q;
    logic low_carry_q;
    logic [HighW-1:0] high_sum_q;
    logic [HighW-1:0] high_carry_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_q <= '0;
        low_carry_q <= 1'b0;
        high_sum_q <= '0;
        high_carry_q <= '0;
      end else if (low_load) begin
        low_q <= low_add[LowW-1:0];
        low_carry_q <= low_add[LowW];
        high_sum_q <= second_sum[SumW-1:LowW];
        high_carry_q <= second_carry[SumW-1:LowW];
      end
    end

    logic [HighW-1:0] high;
    logic [SumW-1:0] total;
    logic [MseAccW-1:0] acc_d;

    assign high  = high_sum_q + high_carry_q + HighW'(low_carry_q);
    assign total = {high, low_q};

    // The sum saturates instead of wrapping, so a large error never reads
    // back as a small MSE
    always_comb begin
      if (!update) begin
        acc_d = acc_q;
      end else if (total[MseAccW]) begin
        acc_d = '1;
      end else begin
        acc_d = total[MseAccW-1:0];
      end
    end

    // MSE status. It is decoded from the held sum with the shift of the same
    // window, so a read always sees the pair of values the datapath holds.
    logic [MseAccW-1:0] mse_scaled;

    assign mse_scaled = acc_q >> cfg_i.mse_shift;
    assign mon_csr_mse_o[p] = (|mse_scaled[MseAccW-1:MseW]) ? '1 : mse_scaled[MseW-1:0];

    // Impulse counter
    logic [ClipCountW-1:0] impulse_q;
    logic impulse_step;

    assign impulse_seen[p] = update & slc_mon_out_s9_i[p].impulse;
    assign impulse_step = impulse_seen[p] & ~&impulse_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_q <= '0;
        impulse_q <= '0;
      end else if (window_load) begin
        acc_q <= acc_d;
        impulse_q <= impulse_q + ClipCountW'(impulse_step);
      end
    end

    assign mon_csr_impulse_count_o[p] = impulse_q;

    // SNR: the MSE is registered in slot 0, its leading one and the six bits
    // below it in slot 1, and the table sum at the window edge
    logic [MseW-1:0] mse_q;
    logic [LogExpW-1:0] exponent;
    logic [LogIndexW-1:0] index;
    logic [LogExpW-1:0] exponent_q;
    logic [LogIndexW-1:0] index_q;
    logic zero_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mse_q <= '0;
      end else if (square_load) begin
        mse_q <= mon_csr_mse_o[p];
      end
    end

    always_comb begin
      exponent = '0;
      for (int b = 1; b < MseW; b++) begin
        if (mse_q[b]) exponent = LogExpW'(b);
      end
    end

    assign index = LogIndexW'((mse_q << (LogExpW'(MseW - 1) - exponent)) >> (MseW - 1 - LogIndexW));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        exponent_q <= '0;
        index_q <= '0;
        zero_q <= 1'b1;
      end else if (low_load) begin
        exponent_q <= exponent;
        index_q <= index;
        zero_q <= mse_q == '0;
      end
    end

    logic signed [LogW+1:0] snr_diff;
    logic [SnrW-1:0] snr_q;

    assign snr_diff = (LogW + 2)'(SnrReference) - (LogW + 2)'(log_exponent(
        exponent_q
    )) - (LogW + 2)'(log_mantissa(
        index_q
    ));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snr_q <= '1;
      end else if (window_load) begin
        if (zero_q) begin
          snr_q <= '1;
        end else if (snr_diff < 0) begin
          snr_q <= '0;
        end else begin
          snr_q <= SnrW'(snr_diff);
        end
      end
    end

    assign mon_csr_snr_o[p] = snr_q;
  end

  // Cable diagnostics
  logic diag_done;

  lor_mon_diag u_diag (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tb_i(tb_i),
      .cfg_i(cfg_i),
      .ec_mon_coef_i(ec_mon_coef_i),
      .afe_mon_line_offset_i(afe_mon_line_offset_i),
      .mon_csr_diag_busy_o(mon_csr_diag_busy_o),
      .mon_csr_diag_tap_o(mon_csr_diag_tap_o),
      .mon_csr_diag_amplitude_o(mon_csr_diag_amplitude_o),
      .mon_csr_diag_distance_o(mon_csr_diag_distance_o),
      .mon_csr_diag_done_o(diag_done)
  );

  // Interrupt events, high in the slot-0 cycle after the edge
  logic impulse_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      impulse_event_q <= 1'b0;
    end else begin
      impulse_event_q <= window_load & (|impulse_seen);
    end
  end

  always_comb begin
    mon_csr_irq_o = '0;
    mon_csr_irq_o.impulse = impulse_event_q;
    mon_csr_irq_o.diag_done = diag_done;
  end

endmodule
