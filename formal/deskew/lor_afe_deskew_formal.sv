// Formal harness of one deskew FIFO against a sequence-number reference
module lor_afe_deskew_formal
  import lor_pkg::*;
#(
    parameter int unsigned MaxDepth = SkewMax,
    parameter bit Realign = 1'b1
) (
    input logic clk_i,
    // The assertions sample the reset, the flops use it asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic write_i,
    input logic placeholder_i,
    input logic [SkewW-1:0] depth_i,
    input logic align_i,
    input logic others_ready_i,
    input logic others_surplus_i
);

  localparam int unsigned SeqW = 4;
  localparam int unsigned DataW = SeqW + 1;
  localparam int unsigned Entries = MaxDepth + 2;
  localparam logic [DataW-1:0] Placeholder = {1'b1, SeqW'(0)};

  // Start in reset
  // The initial value is the usual way to pin the first state of a proof
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Windows of a sample cycle and an edge cycle. The design's slot 0 sits
  // between the edge and the sample, and the FIFO only sees it when a second
  // read is due, so the harness inserts it only then to keep the proof short.
  typedef enum logic [1:0] {
    SlotSecond,
    SlotSample,
    SlotEdge
  } slot_e;

  slot_e slot_q;
  logic  second_slot;
  logic  sample;
  logic  window_edge;
  logic  second_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= SlotSample;
    end else begin
      unique case (slot_q)
        SlotSample: slot_q <= SlotEdge;
        SlotEdge: slot_q <= second_due ? SlotSecond : SlotSample;
        default: slot_q <= SlotSample;
      endcase
    end
  end

  assign second_slot = slot_q == SlotSecond;
  assign sample = slot_q == SlotSample;
  assign window_edge = slot_q == SlotEdge;

  // Window-held controls change only in the first cycle of a window
  logic [SkewW-1:0] depth_q;
  logic align_q;
  logic others_ready_q;
  logic others_surplus_q;
  logic write_q;
  logic placeholder_q;
  logic window_first;
  logic after_second_q;
  logic read_q;

  always @(posedge clk_i) begin
    after_second_q <= second_slot;
    depth_q <= depth_i;
    align_q <= align_i;
    others_ready_q <= others_ready_i;
    others_surplus_q <= others_surplus_i;
    write_q <= write_i;
    placeholder_q <= placeholder_i;
  end

  assign window_first = second_slot || (sample && !after_second_q);

  always @(*) begin
    assume (depth_i <= SkewW'(MaxDepth));
    if (!Realign) begin
      assume (!placeholder_i && !others_surplus_i);
    end
    if (started_q && !window_first) begin
      assume (depth_i == depth_q);
      assume (align_i == align_q);
      assume (others_ready_i == others_ready_q);
      assume (others_surplus_i == others_surplus_q);
      assume (write_i == write_q);
      assume (placeholder_i == placeholder_q);
    end
  end

  // Device under proof, written with sequence numbers
  logic [SeqW-1:0] write_seq_q;
  logic ready;
  logic surplus;
  logic [DataW-1:0] head;
  logic [SkewW-1:0] fill;
  logic [SkewW-1:0] count;
  logic [SkewW:0] count_next;
  logic read;
  logic read_second;
  logic [DataW-1:0] write_data;

  assign read = ready && others_ready_i;
  assign read_second = second_slot && surplus && others_surplus_i;
  assign write_data = {1'b0, placeholder_i ? write_seq_q + 1'b1 : write_seq_q};

  lor_afe_deskew #(
      .DataW(DataW),
      .Placeholder(Placeholder),
      .MaxDepth(MaxDepth)
  ) u_deskew (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sample_i(sample),
      .edge_i(window_edge),
      .write_i(write_i),
      .placeholder_i(placeholder_i),
      .data_i(write_data),
      .depth_i(depth_i),
      .align_i(align_i),
      .read_i(read),
      .read_second_i(read_second),
      .ready_o(ready),
      .surplus_o(surplus),
      .data_o(head),
      .fill_o(fill),
      .count_o(count),
      .count_next_o(count_next)
  );

  always @(posedge clk_i) begin
    read_q <= window_edge && read;
  end

  // The environment never overflows the spare entry
  always @(*) begin
    if (window_edge) begin
      assume (count_next <= (SkewW + 1)'(Entries));
    end
  end

  // Reference: the sequence number at the head, the written history and the
  // numbers that went to placeholders. Aligning moves the head to the newest
  // depth + 1 entries of the history.
  logic [SeqW-1:0] head_q;
  logic head_valid_q;
  logic [SkewW-1:0] history_q;
  logic [(1<<SeqW)-1:0] held_q;
  logic [SkewW-1:0] aligned_count;
  logic [SeqW-1:0] head_seq;
  logic [SeqW-1:0] unread;
  logic [DataW-1:0] head_expected;
  logic [1:0] written;
  logic [SkewW:0] history_sum;

  assign aligned_count = (history_q > depth_i) ? depth_i + 1'b1 : history_q;
  assign head_seq = align_i ? write_seq_q - SeqW'(aligned_count) : head_q;
  assign unread = write_seq_q - head_seq;
  assign head_expected = held_q[head_seq] ? Placeholder : {1'b0, head_seq};
  assign written = 2'(write_i) + 2'(placeholder_i);
  assign history_sum = {1'b0, history_q} + (SkewW + 1)'(written);

  // A second read is due when a read leaves depth + 2 or more unread entries
  logic [SeqW:0] unread_after;

  assign unread_after = {1'b0, unread} + (SeqW + 1)'(written) - (SeqW + 1)'(read);
  assign second_due   = Realign && read && unread_after >= (SeqW + 1)'(depth_i) + (SeqW + 1)'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_seq_q <= '0;
      history_q <= '0;
      held_q <= '0;
      head_q <= '0;
      head_valid_q <= 1'b0;
    end else if (window_edge) begin
      write_seq_q <= write_seq_q + SeqW'(written);
      history_q   <= (history_sum > (SkewW + 1)'(Entries)) ? SkewW'(Entries) : SkewW'(history_sum);
      if (placeholder_i) begin
        held_q[write_seq_q] <= 1'b1;
      end
      if (write_i) begin
        held_q[placeholder_i?write_seq_q+1'b1 : write_seq_q] <= 1'b0;
      end
      if (align_i || head_valid_q) begin
        head_q <= read ? head_seq + 1'b1 : head_seq;
        head_valid_q <= 1'b1;
      end
    end else if (read_second) begin
      head_q <= head_q + 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && started_q && window_edge && (align_i || head_valid_q)) begin
      // Reads return every written entry once and in order, placeholders
      // included, and an aligned read returns the entry that is exactly the
      // depth old
      if (read) begin
        assert (head == head_expected);
      end

      // Ready means more unread entries than the depth
      assert (ready == (unread > SeqW'(depth_i)));

      // Nothing is read that was never written
      if (read) begin
        assert (count != '0 && count <= fill);
      end
    end

    // The second read takes the next entry, and a surplus means at least
    // depth + 2 unread entries after the edge
    if (rst_ni && started_q && second_slot && head_valid_q) begin
      assert (surplus);
      if (read_second) begin
        assert (head == (held_q[head_q] ? Placeholder : {1'b0, head_q}));
        assert (fill >= SkewW'(write_seq_q - head_q));
      end
    end

    // A read that leaves no surplus reports none
    if (Realign && rst_ni && started_q && sample && !after_second_q && read_q) begin
      assert (!surplus);
    end
  end

endmodule
