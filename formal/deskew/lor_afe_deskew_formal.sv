// Formal harness of one deskew FIFO against a sequence-number reference
module lor_afe_deskew_formal
  import lor_pkg::*;
#(
    parameter int unsigned MaxDepth = DeskewDepthMax,
    parameter bit Realign = 1'b1
) (
    input logic clk_i,
    // The assertions sample the reset, the flops use it asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic write_i,
    input logic placeholder_i,
    input logic [DeskewDepthW-1:0] depth_i,
    input logic align_i,
    input logic others_ready_i,
    input logic others_surplus_i
);

  // Sequence numbers tell a full FIFO from an empty one
  localparam int unsigned Entries = MaxDepth + 2;
  localparam int unsigned SeqW = $clog2(Entries) + 1;
  localparam int unsigned DataW = SeqW + 1;
  localparam int unsigned CountW = DeskewCountW;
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
  logic [DeskewDepthW-1:0] depth_q;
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
    assume (depth_i <= DeskewDepthW'(MaxDepth));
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
  logic [CountW-1:0] fill;
  logic [CountW-1:0] count;
  logic [CountW:0] count_next;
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
      assume (count_next <= (CountW + 1)'(Entries));
    end
  end

  // Reference: the sequence number at the head, the written history and the
  // numbers that went to placeholders. The head starts at the first write, and
  // aligning moves it to the newest depth + 1 entries of the history.
  logic [SeqW-1:0] head_q;
  logic [CountW-1:0] history_q;
  logic [(1<<SeqW)-1:0] held_q;
  logic [CountW-1:0] aligned_count;
  logic [SeqW-1:0] head_seq;
  logic [SeqW-1:0] unread;
  logic [DataW-1:0] head_expected;
  logic [1:0] written;
  logic [CountW:0] history_sum;

  assign aligned_count = (history_q > CountW'(depth_i)) ? CountW'(depth_i) + 1'b1 : history_q;
  assign head_seq = align_i ? write_seq_q - SeqW'(aligned_count) : head_q;
  assign unread = write_seq_q - head_seq;
  assign head_expected = held_q[head_seq] ? Placeholder : {1'b0, head_seq};
  assign written = 2'(write_i) + 2'(placeholder_i);
  assign history_sum = {1'b0, history_q} + (CountW + 1)'(written);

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
    end else if (window_edge) begin
      write_seq_q <= write_seq_q + SeqW'(written);
      history_q <= (history_sum > (CountW + 1)'(Entries)) ? CountW'(Entries) : CountW'(history_sum);
      if (placeholder_i) begin
        held_q[write_seq_q] <= 1'b1;
      end
      if (write_i) begin
        held_q[placeholder_i?write_seq_q+1'b1 : write_seq_q] <= 1'b0;
      end
      head_q <= read ? head_seq + 1'b1 : head_seq;
    end else if (read_second) begin
      head_q <= head_q + 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && started_q && window_edge) begin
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
    if (rst_ni && started_q && second_slot) begin
      assert (surplus);
      if (read_second) begin
        assert (head == (held_q[head_q] ? Placeholder : {1'b0, head_q}));
        assert (fill >= CountW'(SeqW'(write_seq_q - head_q)));
      end
    end

    // A read that leaves no surplus reports none
    if (Realign && rst_ni && started_q && sample && !after_second_q && read_q) begin
      assert (!surplus);
    end
  end

  // Induction invariants. The write pointer follows the sequence number, every
  // written entry still holds its own number or the placeholder, and the
  // unread count is the reference's. The registered head, ready and surplus
  // are rebuilt in every window, so the induction depth covers them.
  localparam int unsigned PtrW = $clog2(Entries);
  localparam int unsigned SeqSpan = 1 << SeqW;

  logic [SeqW-1:0] unread_ref;

  assign unread_ref = write_seq_q - head_q;

  always @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      assert (slot_q != slot_e'(2'd3));
      assert (u_deskew.fill_q == history_q);
      assert (history_q <= CountW'(Entries));
      assert (u_deskew.write_ptr_q == PtrW'(32'(write_seq_q) % Entries));
      assert (u_deskew.count_q <= u_deskew.fill_q);
      assert (u_deskew.count_q == CountW'(unread_ref));
    end
  end

  for (genvar age = 1; age <= Entries; age++) begin : g_entry_age
    logic [SeqW-1:0] seq;
    logic [PtrW-1:0] ptr;

    assign seq = write_seq_q - SeqW'(age);
    assign ptr = PtrW'((32'(u_deskew.write_ptr_q) + Entries - age) % Entries);

    always @(posedge clk_i) begin
      if (rst_ni && started_q && history_q >= CountW'(age)) begin
        assert (u_deskew.entry_q[ptr] == (held_q[seq] ? Placeholder : {1'b0, seq}));
      end
    end
  end

  // A read at the largest depth, and with realignments a placeholder read and
  // a second read, are reachable
  always @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      cover (window_edge && read && depth_i == DeskewDepthW'(MaxDepth));
    end
  end

  if (Realign) begin : g_realign_cover
    always @(posedge clk_i) begin
      if (rst_ni && started_q) begin
        cover (window_edge && read && head == Placeholder);
        cover (read_second);
      end
    end
  end

  // The pointer invariant needs whole turns of the sequence number
  if (SeqSpan % Entries != 0) begin : g_entries_check
    $error("deskew proof needs Entries to divide 2**SeqW");
  end

endmodule
