// Crosspoint packet ledger checker

`include "mcq_defs.vh"

module mcq_xpoint_ledger_check (
    input wire                                   clk,
    input wire                                   rst,
    input wire                                   accept,
    input wire                                   word_write,
    input wire                                   packet_end,
    input wire [               `MCQ_CLASS_W-1:0] write_class,
    input wire [               `MCQ_WORDS_W-1:0] words_total,
    input wire [                `MCQ_TIME_W-1:0] s_row_stamp,
    input wire                                   first_take,
    input wire                                   slice_mode,
    input wire                                   free_apply,
    input wire [               `MCQ_CLASS_W-1:0] cmd_class_reg,
    input wire [               `MCQ_WORDS_W-1:0] cmd_words_reg,
    input wire                                   read_apply,
    input wire                                   discard_apply,
    input wire [               `MCQ_WORDS_W-1:0] free_words,
    input wire                                   dep_valid_reg,
    input wire [`MCQ_CLASSES*`MCQ_XP_USED_W-1:0] class_used,
    input wire                                   class_clear,
    input wire                                   open_valid_reg,
    input wire [               `MCQ_CLASS_W-1:0] open_class_reg,
    input wire [               `MCQ_WORDS_W-1:0] open_words_reg,
    input wire                                   rd_valid_reg,
    input wire [             `MCQ_SIDE_PARITY:0] read_side
);

  localparam CLASSES = `MCQ_CLASSES;
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam USED_W = `MCQ_XP_USED_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam STAMP_W = `MCQ_TIME_W;

  typedef struct packed {
    logic [WORDS_W-1:0] words;
    logic [STAMP_W-1:0] stamp;
  } packet_t;

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // Keep the written packets of every class in order
  // A queue entry is a packet whose last word is written. The open packet
  // is the head of its class while the queue of that class is empty.
  packet_t               packets_q        [CLASSES] [$];
  logic    [STAMP_W-1:0] open_stamp_reg;
  logic    [ USED_W-1:0] ledger_reg       [CLASSES];
  logic    [WORDS_W-1:0] head_reads_reg   [CLASSES];
  logic                  expect_valid_reg;
  logic    [STAMP_W-1:0] expect_stamp_reg;

  logic    [STAMP_W-1:0] packet_stamp;
  logic    [ USED_W-1:0] cmd_used;
  logic    [WORDS_W-1:0] cmd_reads;
  logic                  cmd_queued;
  packet_t               cmd_front;
  logic                  cmd_open;
  logic    [WORDS_W-1:0] head_written;
  logic    [STAMP_W-1:0] head_stamp;

  // Look up the head of the commanded class
  always_comb begin
    packet_stamp = first_take ? s_row_stamp : open_stamp_reg;
    cmd_used = class_used[cmd_class_reg*USED_W+:USED_W];
    cmd_reads = head_reads_reg[cmd_class_reg];
    cmd_queued = packets_q[cmd_class_reg].size() != 0;
    cmd_front = cmd_queued ? packets_q[cmd_class_reg][0] : '0;
    cmd_open = open_valid_reg && open_class_reg == cmd_class_reg;
    head_written = cmd_queued ? cmd_front.words : cmd_open ? open_words_reg : '0;
    head_stamp = cmd_queued ? cmd_front.stamp : open_stamp_reg;
  end

  // Follow writes, frees and departures
  always_ff @(posedge clk) begin
    if (rst || class_clear) begin
      for (int index = 0; index < CLASSES; index++) begin
        packets_q[index].delete();
        ledger_reg[index]     <= '0;
        head_reads_reg[index] <= '0;
      end
      expect_valid_reg <= 1'b0;
    end else begin
      for (int index = 0; index < CLASSES; index++) begin
        ledger_reg[index] <= ledger_reg[index] +
            USED_W'(word_write && write_class == CLASS_W'(index)) -
            (free_apply && cmd_class_reg == CLASS_W'(index) ? USED_W'(free_words) : '0);
      end

      // Drop the head on its departure, before the packet that ends now is
      // queued behind it
      if (dep_valid_reg && cmd_queued) begin
        void'(packets_q[cmd_class_reg].pop_front());
      end
      if (dep_valid_reg) begin
        head_reads_reg[cmd_class_reg] <= '0;
      end else if (read_apply) begin
        head_reads_reg[cmd_class_reg] <= cmd_reads + 1'b1;
      end
      if (packet_end) begin
        packets_q[write_class].push_back('{words: words_total, stamp: packet_stamp});
      end

      expect_valid_reg <= read_apply && cmd_reads == '0;
      expect_stamp_reg <= head_stamp;
    end
    if (accept) begin
      open_stamp_reg <= s_row_stamp;
    end
  end

  // Occupancy equals the words charged minus the words freed
  generate
    for (genvar class_index = 0; class_index < CLASSES; class_index++) begin : g_class
      a_occupancy :
      assert property (@(posedge clk) disable iff (rst || !armed)
          ledger_reg[class_index] == class_used[class_index*USED_W+:USED_W]);
    end
  endgenerate

  // Never free more words than the class holds
  a_no_double_free :
  assert property (@(posedge clk) disable iff (rst || !armed)
      free_apply |-> USED_W'(free_words) <= cmd_used);

  // Every departure belongs to a complete packet
  a_departure_once :
  assert property (@(posedge clk) disable iff (rst || !armed) dep_valid_reg |-> cmd_queued);

  // A packet is read or discarded, never both
  a_read_or_discard :
  assert property (@(posedge clk) disable iff (rst || !armed)
      discard_apply |-> cmd_reads == '0 && cmd_queued &&
      (slice_mode || cmd_words_reg == cmd_front.words));

  // A departure frees exactly the words of its packet
  // A slice's free takes every word not read yet, pads included.
  a_words_freed_all :
  assert property (@(posedge clk) disable iff (rst || !armed)
      dep_valid_reg && read_apply && !slice_mode |-> cmd_reads + 1'b1 == cmd_front.words);

  a_slice_freed_all :
  assert property (@(posedge clk) disable iff (rst || !armed)
      dep_valid_reg && slice_mode |-> cmd_reads + free_words == cmd_front.words);

  // A read names a word of the head packet written in an earlier cycle
  a_read_behind_write :
  assert property (@(posedge clk) disable iff (rst || !armed)
      read_apply |-> cmd_used != '0 && cmd_reads < head_written);

  // The first word read after a departure is the oldest packet's first word
  // A side word that fails its parity, from an injected error, is skipped.
  wire [STAMP_W-1:0] read_stamp;
  wire               read_side_ok;

  assign read_stamp   = read_side[`MCQ_SIDE_STAMP_LSB+:STAMP_W];
  assign read_side_ok = !(^read_side);

  a_order :
  assert property (@(posedge clk) disable iff (rst || !armed)
      rd_valid_reg && expect_valid_reg && read_side_ok |-> read_stamp == expect_stamp_reg);

endmodule

bind mcq_xpoint mcq_xpoint_ledger_check u_ledger_check (
    .clk           (clk),
    .rst           (rst),
    .accept        (accept),
    .word_write    (word_write),
    .packet_end    (packet_end),
    .write_class   (write_class),
    .words_total   (words_total),
    .s_row_stamp   (s_row_stamp),
    .first_take    (first_take),
    .slice_mode    (slice_mode),
    .free_apply    (free_apply),
    .cmd_class_reg (cmd_class_reg),
    .cmd_words_reg (cmd_words_reg),
    .read_apply    (read_apply),
    .discard_apply (discard_apply),
    .free_words    (free_words),
    .dep_valid_reg (dep_valid_reg),
    .class_used    (class_used),
    .class_clear   (class_clear),
    .open_valid_reg(open_valid_reg),
    .open_class_reg(open_class_reg),
    .open_words_reg(open_words_reg),
    .rd_valid_reg  (rd_valid_reg),
    .read_side     (m_rd_data[`MCQ_CODE_W+:`MCQ_SIDE_PARITY+1])
);
