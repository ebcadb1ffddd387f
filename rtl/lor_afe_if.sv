// Symbol interface to the AFE and PCS
//
// The slot and round-phase counters start with the datapath reset release and
// drive the strobe and the time base of every unit. At each window edge we
// capture the ADC words and PCS controls and move the four transmit delay
// lines, which are fed from small input buffers. On the way out each physical
// pair passes its own deskew FIFO, and the read side applies the pair map and
// the polarity flip. A realignment drops or pads one symbol on the way in, and
// the read side makes up for a padded one with a second read in slot 1.
module lor_afe_if
  import lor_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    output logic afe_strobe_o,
    input logic [NumPairs-1:0][AdcW-1:0] afe_adc_i,
    input logic [NumPairs-1:0][TxW-1:0] pcs_tx_i,
    input logic pcs_lpi_i,
    input logic pcs_data_start_i,
    input realign_t ted_afe_realign_i,
    input logic signed [LineOffW-1:0] ted_afe_line_target_i,
    // Only the alignments, skew, pair map and polarity fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input align_status_t align_all_status_i,
    input csr_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output timebase_t afe_all_tb_o,
    output logic [NumPairs-1:0][AdcW-1:0] afe_rxf_adc_s0_o,
    output logic [NumPairs-1:0][TxLineDepth-1:0][TxW-1:0] afe_all_txline_s0_o,
    output logic signed [LineOffW-1:0] afe_all_line_offset_o,
    output logic afe_seq_lpi_s0_o,
    output logic afe_seq_data_start_s0_o,
    // The PCS takes the soft value and decision, the rest of the slicer record
    // goes to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input slicer_out_t [NumPairs-1:0] slc_afe_out_s9_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NumPairs-1:0][SoftW-1:0] pcs_rx_soft_o,
    output logic [NumPairs-1:0][DecW-1:0] pcs_rx_dec_o,
    output logic [NumPairs-1:0] pcs_rx_erasure_o,
    output logic pcs_rx_valid_o
);

  localparam int unsigned EntryW = SoftW + DecW + 1;

  typedef struct packed {
    logic [SoftW-1:0] soft_value;
    logic [DecW-1:0] dec;
    logic erasure;
  } deskew_entry_t;

  // Time base
  logic [SlotW-1:0] slot_q;
  logic [PhaseW-1:0] phase_q;
  logic strobe_q;
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q   <= '0;
      strobe_q <= 1'b0;
    end else begin
      slot_q   <= (slot_q == SlotW'(SlotsPerSym - 1)) ? '0 : slot_q + 1'b1;
      strobe_q <= slot_q == SlotW'(SlotsPerSym - 2);
    end
  end

  // Phase resets to 3 because the first strobe moves it to 0 for window 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseW'(SymsPerRound - 1);
      run_q   <= 1'b0;
    end else if (strobe_q) begin
      phase_q <= phase_q + 1'b1;
      run_q   <= 1'b1;
    end
  end

  assign afe_strobe_o = strobe_q;

  // Copies of the strobe register enable the capture, each input buffer and
  // deskew FIFO, and every LineGroupAges ages of a transmit line, because the
  // lines alone hold thousands of enabled flops and one register cannot drive
  // them. The line copies also carry the hold and the advance select of the
  // line move. All copies carry keep so that synthesis does not merge them.
  localparam int unsigned LineGroupAges = 4;
  localparam int unsigned LineGroups = (TxLineDepth + LineGroupAges - 1) / LineGroupAges;

  logic capture_edge_q;
  logic [NumPairs-1:0] deskew_edge_q;
  logic [NumPairs-1:0] buffer_edge_q;
  logic [NumPairs-1:0][LineGroups-1:0] line_edge_q;
  logic [NumPairs-1:0][LineGroups-1:0] line_advance_q;
  logic line_hold;
  logic line_advance;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_edge_q <= 1'b0;
    end else begin
      capture_edge_q <= slot_q == SlotW'(SlotsPerSym - 2);
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_edge
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        deskew_edge_q[p] <= 1'b0;
        buffer_edge_q[p] <= 1'b0;
      end else begin
        deskew_edge_q[p] <= slot_q == SlotW'(SlotsPerSym - 2);
        buffer_edge_q[p] <= slot_q == SlotW'(SlotsPerSym - 2);
      end
    end

    for (genvar g = 0; g < LineGroups; g++) begin : g_group
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          line_edge_q[p][g] <= 1'b0;
          line_advance_q[p][g] <= 1'b0;
        end else begin
          line_edge_q[p][g] <= slot_q == SlotW'(SlotsPerSym - 2) && !line_hold;
          if (slot_q == SlotW'(SlotsPerSym - 2)) begin
            line_advance_q[p][g] <= line_advance;
          end
        end
      end
    end
  end

  always_comb begin
    afe_all_tb_o = '0;
    afe_all_tb_o.run = run_q;
    afe_all_tb_o.win_edge = strobe_q;
    afe_all_tb_o.slot = slot_q;
    afe_all_tb_o.phase = phase_q;
  end

  // Input capture
  logic [NumPairs-1:0][AdcW-1:0] adc_s0_q;
  logic lpi_s0_q;
  logic data_start_s0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_s0_q <= '0;
      lpi_s0_q <= 1'b0;
      data_start_s0_q <= 1'b0;
    end else if (capture_edge_q) begin
      adc_s0_q <= afe_adc_i;
      lpi_s0_q <= pcs_lpi_i;
      data_start_s0_q <= pcs_data_start_i;
    end
  end

  assign afe_rxf_adc_s0_o = adc_s0_q;
  assign afe_seq_lpi_s0_o = lpi_s0_q;
  assign afe_seq_data_start_s0_o = data_start_s0_q;

  // Line offset. The offset steps by one toward the follower position that
  // lor_ted held RealignShiftDelay - 1 windows before, so the lines move at
  // the edge into the shift window of a realignment. A step up holds every
  // line for one symbol and a step down advances it by two words, so the
  // words in a line always stay contiguous.
  localparam int unsigned TargetStages = RealignShiftDelay - 1;

  logic [TargetStages-1:0][LineOffW-1:0] target_q;
  logic signed [LineOffW-1:0] target_due;
  logic signed [LineOffW-1:0] offset_q;
  logic signed [LineOffW-1:0] offset_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q <= '0;
      offset_q <= '0;
    end else if (capture_edge_q) begin
      target_q <= {target_q[TargetStages-2:0], ted_afe_line_target_i};
      offset_q <= offset_next;
    end
  end

  assign target_due = $signed(target_q[TargetStages-1]);

  assign line_hold = target_due > offset_q;
  assign line_advance = target_due < offset_q;

  always_comb begin
    offset_next = offset_q;
    if (line_hold) begin
      offset_next = offset_q + LineOffW'(1);
    end else if (line_advance) begin
      offset_next = offset_q - LineOffW'(1);
    end
  end

  assign afe_all_line_offset_o = offset_q;

  // Sources of the first two line ages. Age 0 of window T holds the word
  // LineAhead + o older than the newest one, so at the edge age 0 takes pick
  // LineAhead + o' of the incoming word and the buffer (o' the next offset),
  // and on an advance age 1 takes the pick after it. The one-hot picks are
  // loaded in slot 1.
  localparam int unsigned Picks = LineBufferWords + 1;
  localparam logic signed [LineOffW:0] PickBase = (LineOffW + 1)'(LineAhead);

  logic signed [LineOffW:0] head_index;
  logic [Picks-1:0] head_pick_q;
  logic [Picks-1:0] second_pick_q;

  assign head_index = PickBase + (LineOffW + 1)'(offset_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_pick_q   <= '0;
      second_pick_q <= '0;
    end else if (slot_q == SlotW'(SlotsPerSym - 2)) begin
      for (int i = 0; i < Picks; i++) begin
        head_pick_q[i]   <= head_index == (LineOffW + 1)'(i);
        second_pick_q[i] <= head_index + (LineOffW + 1)'(1) == (LineOffW + 1)'(i);
      end
    end
  end

  // Input buffers and transmit delay lines, one register per age
  for (genvar p = 0; p < NumPairs; p++) begin : g_txline
    logic [LineBufferWords-1:0][TxW-1:0] buffer_q;
    logic [Picks-1:0][TxW-1:0] picks;
    logic [TxW-1:0] head_word;
    logic [TxW-1:0] second_word;
    logic [TxLineDepth-1:0][TxW-1:0] line_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buffer_q <= '0;
      end else if (buffer_edge_q[p]) begin
        buffer_q <= {buffer_q[LineBufferWords-2:0], pcs_tx_i[p]};
      end
    end

    assign picks = {buffer_q, pcs_tx_i[p]};

    always_comb begin
      head_word   = '0;
      second_word = '0;
      for (int i = 0; i < Picks; i++) begin
        head_word   = head_word | (picks[i] & {TxW{head_pick_q[i]}});
        second_word = second_word | (picks[i] & {TxW{second_pick_q[i]}});
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_q[0] <= '0;
      end else if (line_edge_q[p][0]) begin
        line_q[0] <= head_word;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_q[1] <= '0;
      end else if (line_edge_q[p][1/LineGroupAges]) begin
        line_q[1] <= line_advance_q[p][1/LineGroupAges] ? second_word : line_q[0];
      end
    end

    for (genvar a = 2; a < TxLineDepth; a++) begin : g_age
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          line_q[a] <= '0;
        end else if (line_edge_q[p][a/LineGroupAges]) begin
          line_q[a] <= line_advance_q[p][a/LineGroupAges] ? line_q[a-2] : line_q[a-1];
        end
      end
    end

    assign afe_all_txline_s0_o[p] = line_q;
  end

  // Realignment, delayed to the edge that ends the window holding index n_w
  logic [RealignOutputDelay-1:0] drop_q;
  logic [RealignOutputDelay-1:0] insert_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q   <= '0;
      insert_q <= '0;
    end else if (capture_edge_q) begin
      drop_q <= {
        drop_q[RealignOutputDelay-2:0], ted_afe_realign_i.valid && ted_afe_realign_i.forward
      };
      insert_q <= {
        insert_q[RealignOutputDelay-2:0], ted_afe_realign_i.valid && !ted_afe_realign_i.forward
      };
    end
  end

  // Deskew FIFOs
  localparam deskew_entry_t Placeholder = '{soft_value: '0, dec: '0, erasure: 1'b1};

  logic [NumPairs-1:0] deskew_valid;
  logic deskew_drop;
  logic deskew_insert;
  logic [NumPairs-1:0][DeskewDepthW-1:0] deskew_depth;
  logic [NumPairs-1:0][DeskewDepthW-1:0] depth_q;
  logic started_q;
  logic deskew_align;
  logic [NumPairs-1:0] deskew_ready;
  logic [NumPairs-1:0] deskew_surplus;
  logic deskew_read;
  logic deskew_read_second;
  deskew_entry_t [NumPairs-1:0] deskew_head;
  // Levels are watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumPairs-1:0][DeskewCountW-1:0] deskew_fill;
  logic [NumPairs-1:0][DeskewCountW-1:0] deskew_count;
  logic [NumPairs-1:0][DeskewCountW:0] deskew_count_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign deskew_drop   = drop_q[RealignOutputDelay-1];
  assign deskew_insert = insert_q[RealignOutputDelay-1];

  for (genvar p = 0; p < NumPairs; p++) begin : g_deskew
    deskew_entry_t entry;
    logic [SkewW-1:0] skew;

    assign entry.soft_value = slc_afe_out_s9_i[p].soft_value;
    assign entry.dec = slc_afe_out_s9_i[p].dec;
    assign entry.erasure = 1'b0;
    assign deskew_valid[p] = slc_afe_out_s9_i[p].valid;

    // Depth SKEW + 1 - alignment
    assign skew = (cfg_i.skew[p] > SkewW'(SkewMax)) ? SkewW'(SkewMax) : cfg_i.skew[p];
    assign deskew_depth[p] = DeskewDepthW'(skew) + DeskewDepthW'(1) -
        DeskewDepthW'($signed(align_all_status_i.pair[p]));

    lor_afe_deskew #(
        .DataW(EntryW),
        .Placeholder(Placeholder)
    ) u_deskew (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .sample_i(slot_q == SlotW'(1)),
        .edge_i(deskew_edge_q[p]),
        .write_i(deskew_valid[p] && !deskew_drop),
        .placeholder_i(deskew_insert),
        .data_i(entry),
        .depth_i(deskew_depth[p]),
        .align_i(deskew_align),
        .read_i(deskew_read),
        .read_second_i(deskew_read_second),
        .ready_o(deskew_ready[p]),
        .surplus_o(deskew_surplus[p]),
        .data_o(deskew_head[p]),
        .fill_o(deskew_fill[p]),
        .count_o(deskew_count[p]),
        .count_next_o(deskew_count_next[p])
    );
  end

  // Until the first read, and again after a depth change, every pair lines up
  // on its newest entries. Otherwise a pair that fills early would run ahead,
  // and a new depth would stall all four lanes or build up extra latency. A
  // new depth that a pair has not yet filled keeps the lanes aligning until
  // the next read, so the other pairs do not run a symbol ahead meanwhile.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q   <= '0;
      started_q <= 1'b0;
    end else if (capture_edge_q) begin
      depth_q   <= deskew_depth;
      started_q <= deskew_read || (started_q && deskew_depth == depth_q);
    end
  end

  // PCS outputs
  logic [NumPairs-1:0][SoftW-1:0] rx_soft_q;
  logic [NumPairs-1:0][DecW-1:0] rx_dec_q;
  logic [NumPairs-1:0] rx_erasure_q;
  logic rx_valid_q;

  // The second read follows a read at the edge when every pair still holds a
  // surplus entry from that edge
  assign deskew_align = !started_q || deskew_depth != depth_q;
  assign deskew_read = &deskew_ready;
  assign deskew_read_second = slot_q == '0 && rx_valid_q && &deskew_surplus;

  // Pair map and polarity
  deskew_entry_t [NumPairs-1:0] lane_entry;

  always_comb begin
    for (int i = 0; i < NumPairs; i++) begin
      lane_entry[i] = deskew_head[cfg_i.pair_map[i]];
      if (cfg_i.polarity[i]) begin
        lane_entry[i].soft_value = (lane_entry[i].soft_value == SoftW'(smin(SoftW))) ?
            SoftW'(smax(SoftW)) : -lane_entry[i].soft_value;
        lane_entry[i].dec = -lane_entry[i].dec;
      end
    end
  end

  // Outputs keep the last symbol read through windows without a read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_soft_q <= '0;
      rx_dec_q <= '0;
      rx_erasure_q <= '0;
    end else if ((capture_edge_q && deskew_read) || deskew_read_second) begin
      for (int i = 0; i < NumPairs; i++) begin
        rx_soft_q[i] <= lane_entry[i].soft_value;
        rx_dec_q[i] <= lane_entry[i].dec;
        rx_erasure_q[i] <= lane_entry[i].erasure;
      end
    end
  end

  // Valid is a slot-0 pulse, with a second one in slot 1 after a second read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= (strobe_q && deskew_read) || deskew_read_second;
    end
  end

  assign pcs_rx_soft_o = rx_soft_q;
  assign pcs_rx_dec_o = rx_dec_q;
  assign pcs_rx_erasure_o = rx_erasure_q;
  assign pcs_rx_valid_o = rx_valid_q;

endmodule
