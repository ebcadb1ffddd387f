// Formal harness of one deskew FIFO against a sequence-number reference
module lor_afe_deskew_formal
  import lor_pkg::*;
(
    input logic clk_i,
    // The assertions sample the reset, the flops use it asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic write_i,
    input logic [SkewW-1:0] depth_i,
    input logic align_i,
    input logic others_ready_i
);

  localparam int unsigned SeqW = 5;
  localparam int unsigned Entries = SkewMax + 2;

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

  // Two-cycle windows, sample then edge. The FIFO only needs its sample to
  // fall between two edges, and the shorter window halves the proof depth.
  logic phase_q;
  logic window_edge;
  logic sample;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign sample = !phase_q;
  assign window_edge = phase_q;

  // Window-held controls change only after an edge
  logic [SkewW-1:0] depth_q;
  logic align_q;
  logic others_ready_q;

  always @(posedge clk_i) begin
    depth_q <= depth_i;
    align_q <= align_i;
    others_ready_q <= others_ready_i;
  end

  always @(*) begin
    assume (depth_i <= SkewW'(SkewMax));
    if (started_q && phase_q) begin
      assume (depth_i == depth_q);
      assume (align_i == align_q);
      assume (others_ready_i == others_ready_q);
    end
  end

  // Device under proof, written with sequence numbers
  logic [SeqW-1:0] write_seq_q;
  logic ready;
  logic [SeqW-1:0] head;
  logic [SkewW-1:0] fill;
  logic [SkewW-1:0] count;
  logic [SkewW:0] count_next;
  logic read;

  assign read = ready && others_ready_i;

  lor_afe_deskew #(
      .DataW(SeqW)
  ) u_deskew (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sample_i(sample),
      .edge_i(window_edge),
      .write_i(write_i),
      .data_i(write_seq_q),
      .depth_i(depth_i),
      .align_i(align_i),
      .read_i(read),
      .ready_o(ready),
      .data_o(head),
      .fill_o(fill),
      .count_o(count),
      .count_next_o(count_next)
  );

  // The environment never overflows the spare entry
  always @(*) begin
    if (window_edge) begin
      assume (count_next <= (SkewW + 1)'(Entries));
    end
  end

  // Reference: the sequence number at the head and the written history.
  // Aligning moves the head to the newest depth + 1 entries of the history.
  logic [SeqW-1:0] head_q;
  logic head_valid_q;
  logic [SkewW-1:0] history_q;
  logic [SkewW-1:0] aligned_count;
  logic [SeqW-1:0] head_seq;
  logic [SeqW-1:0] unread;

  assign aligned_count = (history_q > depth_i) ? depth_i + 1'b1 : history_q;
  assign head_seq = align_i ? write_seq_q - SeqW'(aligned_count) : head_q;
  assign unread = write_seq_q - head_seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_seq_q <= '0;
      history_q <= '0;
      head_q <= '0;
      head_valid_q <= 1'b0;
    end else if (window_edge) begin
      if (write_i) begin
        write_seq_q <= write_seq_q + 1'b1;
        if (history_q != SkewW'(Entries)) begin
          history_q <= history_q + 1'b1;
        end
      end
      if (align_i || head_valid_q) begin
        head_q <= read ? head_seq + 1'b1 : head_seq;
        head_valid_q <= 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && started_q && window_edge && (align_i || head_valid_q)) begin
      // Reads return every written entry once and in order, and an aligned
      // read returns the entry that is exactly the depth old
      if (read) begin
        assert (head == head_seq);
      end

      // Ready means more unread entries than the depth
      assert (ready == (unread > SeqW'(depth_i)));

      // Nothing is read that was never written
      if (read) begin
        assert (count != '0 && count <= fill);
      end
    end
  end

endmodule
