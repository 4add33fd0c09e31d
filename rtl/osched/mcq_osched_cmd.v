// Output scheduler command stage

`include "mcq_defs.vh"

module mcq_osched_cmd #(
    parameter NUM_PORTS = 32
) (
    input  wire                                      clk,
    input  wire                                      rst,
    input  wire                                      s_choice_valid,
    input  wire [                  `MCQ_CLASS_W-1:0] s_choice_class,
    input  wire [                  `MCQ_CLASSES-1:0] s_next_valid,
    input  wire [        `MCQ_CLASSES*NUM_PORTS-1:0] s_next_sel,
    input  wire [`MCQ_CLASSES*$clog2(NUM_PORTS)-1:0] s_next_row,
    input  wire [     `MCQ_CLASSES*`MCQ_WORDS_W-1:0] s_next_words,
    input  wire [                  `MCQ_CLASSES-1:0] s_next_mark,
    input  wire [                  `MCQ_CLASSES-1:0] s_next_errored,
    input  wire [                  `MCQ_CLASSES-1:0] s_next_complete,
    input  wire [                  `MCQ_CLASSES-1:0] s_next_hold,
    input  wire [                  `MCQ_CLASSES-1:0] s_next_discard_row,
    input  wire [        `MCQ_CLASSES*NUM_PORTS-1:0] s_next_free_sel,
    input  wire [                  `MCQ_CLASSES-1:0] s_next_row_gang,
    input  wire [                `MCQ_CLASSES*4-1:0] s_next_lane_pad,
    input  wire [                  `MCQ_CLASSES-1:0] s_first_ready,
    input  wire [                     NUM_PORTS-1:0] s_close_valid,
    input  wire [        NUM_PORTS*`MCQ_WORDS_W-1:0] s_close_words,
    input  wire [        NUM_PORTS*`MCQ_WORDS_W-1:0] s_written,
    input  wire                                      s_discard_valid,
    input  wire [                     NUM_PORTS-1:0] s_discard_sel,
    input  wire [                  `MCQ_CLASS_W-1:0] s_discard_class,
    input  wire [                  `MCQ_WORDS_W-1:0] s_discard_words,
    input  wire [                   `MCQ_DISC_W-1:0] s_discard_reason,
    input  wire [                     NUM_PORTS-1:0] s_discard_free_sel,
    input  wire                                      s_discard_row_gang,
    input  wire [                               1:0] s_eg_credit_return,
    input  wire [                               5:0] s_gang_credit_return,
    input  wire [                     NUM_PORTS-1:0] s_set_rows,
    input  wire                                      s_gang_leader,
    input  wire                                      s_gang_member,
    input  wire                                      cfg_out_enable,
    output wire                                      m_start,
    output wire                                      m_slot_idle,
    output wire                                      m_drain,
    output wire                                      m_cur_valid,
    output wire [                  `MCQ_CLASS_W-1:0] m_cur_class,
    output wire [                     NUM_PORTS-1:0] m_cur_sel,
    output wire [                     NUM_PORTS-1:0] m_cmd_sel,
    output wire [                     NUM_PORTS-1:0] m_cmd_lead_sel,
    output wire [                     NUM_PORTS-1:0] m_cmd_free_sel,
    output wire                                      m_cmd_op,
    output wire [                  `MCQ_CLASS_W-1:0] m_cmd_class,
    output wire                                      m_cmd_first,
    output wire                                      m_cmd_last,
    output wire [                  `MCQ_WORDS_W-1:0] m_cmd_words,
    output wire [                               3:0] m_cmd_lane_pad,
    output wire                                      m_cmd_row_gang,
    output wire [                     NUM_PORTS-1:0] m_cmd_prev_sel,
    output wire [                  `MCQ_CLASS_W-1:0] m_cmd_prev_class,
    output wire                                      m_meta_valid,
    output wire                                      m_meta_drop,
    output wire                                      m_meta_filler,
    output wire [             $clog2(NUM_PORTS)-1:0] m_meta_row,
    output wire                                      m_evt_discard,
    output wire [                   `MCQ_DISC_W-1:0] m_evt_discard_reason,
    output wire                                      m_egress_idle
);

  localparam N = NUM_PORTS;
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam ROW_W = $clog2(N);
  localparam DISC_W = `MCQ_DISC_W;
  localparam CREDIT_W = `MCQ_EG_CREDIT_W;
  localparam [CREDIT_W-1:0] CREDIT_RESET = `MCQ_EG_FIFO_DEPTH;
  localparam [WORDS_W-1:0] ONE_WORD = 1;
  localparam GANG_ROWS = 4 * (N / 4);
  localparam integer LANE_BITS = 3;
  localparam [ROW_W-1:0] LANE_MASK = LANE_BITS[ROW_W-1:0];
  localparam [ROW_W-1:0] ROW_ONE = 1;

  // Egress is taken as stuck after this many core cycles without credit
  localparam STUCK_W = 10;
  localparam [STUCK_W-1:0] STUCK_LAST = {STUCK_W{1'b1}};

  // Output drain, taken at a packet boundary
  reg                drain_reg;
  wire               drain;

  wire               choice_valid;
  wire [CLASS_W-1:0] choice_class;
  wire               start;

  assign choice_valid = s_choice_valid;
  assign choice_class = s_choice_class;

  // Chosen candidate
  wire               cand_valid;
  wire [      N-1:0] cand_sel;
  wire [  ROW_W-1:0] cand_row;
  wire [WORDS_W-1:0] cand_words;
  wire               cand_mark;
  wire               cand_errored;
  wire               cand_complete;
  wire               cand_ready;
  wire               cand_hold;
  wire               cand_discard;
  wire [ DISC_W-1:0] cand_reason;
  wire               cand_last;
  reg                cand_close;
  reg  [WORDS_W-1:0] cand_close_words;
  wire [WORDS_W-1:0] cand_final_words;
  wire [      N-1:0] cand_free_sel;
  wire               cand_row_gang;
  wire [        3:0] cand_lane_pad;
  wire               cand_set;

  assign cand_valid = choice_valid && s_next_valid[choice_class];
  assign cand_sel = s_next_sel[choice_class*N+:N];
  assign cand_row = s_next_row[choice_class*ROW_W+:ROW_W];
  assign cand_words = s_next_words[choice_class*WORDS_W+:WORDS_W];
  assign cand_mark = s_next_mark[choice_class];
  assign cand_errored = s_next_errored[choice_class];
  assign cand_complete = s_next_complete[choice_class];
  assign cand_ready = s_first_ready[choice_class];
  assign cand_hold = s_next_hold[choice_class];
  assign cand_free_sel = s_next_free_sel[choice_class*N+:N];
  assign cand_row_gang = s_next_row_gang[choice_class];
  assign cand_lane_pad = s_next_lane_pad[choice_class*4+:4];
  assign cand_set = (cand_sel & s_set_rows) != {N{1'b0}};

  // Discard a marked candidate, or a complete one of a drained output or row
  assign cand_discard = cand_mark || ((drain || s_next_discard_row[choice_class]) &&
      (cand_complete || cand_close));
  assign cand_reason = cand_mark ? (cand_errored ? `MCQ_DISC_ERRORED : `MCQ_DISC_MARKED) :
      drain ? `MCQ_DISC_DISABLED : `MCQ_DISC_DRAIN;
  assign cand_last = cand_discard || (cand_complete && cand_words == ONE_WORD);

  // Current packet, second word onward
  reg                   cur_valid_reg;
  reg     [      N-1:0] cur_sel_reg;
  reg     [  ROW_W-1:0] cur_row_reg;
  reg     [CLASS_W-1:0] cur_class_reg;
  reg     [WORDS_W-1:0] cur_words_reg;
  reg     [WORDS_W-1:0] cur_index_reg;
  reg                   cur_complete_reg;
  reg     [      N-1:0] cur_read_sel_reg;
  reg     [      N-1:0] cur_free_sel_reg;
  reg                   cur_set_reg;
  reg                   cur_row_gang_reg;
  reg     [        3:0] cur_lane_pad_reg;

  reg                   cur_close;
  reg     [WORDS_W-1:0] cur_close_words;
  reg     [WORDS_W-1:0] cur_written;
  wire                  cur_ready;
  wire                  cur_last;
  wire                  cur_fire;

  integer               lookup;

  // Look up the current and chosen rows
  always @(*) begin
    lookup           = 0;
    cur_close        = 1'b0;
    cur_close_words  = {WORDS_W{1'b0}};
    cur_written      = {WORDS_W{1'b0}};
    cand_close       = 1'b0;
    cand_close_words = {WORDS_W{1'b0}};
    for (lookup = 0; lookup < N; lookup = lookup + 1) begin
      if (cur_sel_reg[lookup]) begin
        cur_close       = cur_close | s_close_valid[lookup];
        cur_close_words = cur_close_words | s_close_words[lookup*WORDS_W+:WORDS_W];
        cur_written     = cur_written | s_written[lookup*WORDS_W+:WORDS_W];
      end
      if (cand_sel[lookup]) begin
        cand_close       = cand_close | s_close_valid[lookup];
        cand_close_words = cand_close_words | s_close_words[lookup*WORDS_W+:WORDS_W];
      end
    end
  end

  // Take the final length of a candidate that closes this cycle
  // A discard that starts in the cycle of the close frees this many words,
  // not the declared words of an early push.
  assign cand_final_words = (cand_close && !cand_complete) ? cand_close_words : cand_words;

  // Read rows of an input gang in a port column
  // Word k of the packet is read from row 4g + (k mod 4), so the read select
  // moves on by one row of the set after every read. The row of the packet
  // (cur_sel_reg) stays on the leader, whose progress and close cover the set.
  wire [    N-1:0] cand_read_sel;
  wire [    N-1:0] cur_next_read_sel;
  wire [ROW_W-1:0] cur_next_row;

  genvar row;

  generate
    for (row = 0; row < N; row = row + 1) begin : g_read_sel
      if (row < GANG_ROWS) begin : g_set
        localparam PREV = row - row % 4 + (row % 4 + 3) % 4;

        assign cand_read_sel[row] = s_set_rows[row] ? cand_sel[PREV] : cand_sel[row];
        assign cur_next_read_sel[row] = s_set_rows[row] ? cur_read_sel_reg[PREV] :
            cur_read_sel_reg[row];
      end else begin : g_port
        assign cand_read_sel[row]     = cand_sel[row];
        assign cur_next_read_sel[row] = cur_read_sel_reg[row];
      end
    end
  endgenerate

  assign cur_next_row = (cur_row_reg & ~LANE_MASK) | ((cur_row_reg + 1'b1) & LANE_MASK);

  // Egress credit, with one count per lane of an output gang
  // A beat is issued only with a credit on every lane. Lanes 1 to 3 hold
  // their full count while the column leads no gang, and the column's own
  // count holds its full count while the column is a gang member, whose
  // reader returns its credits to the leader.
  reg  [  CREDIT_W-1:0] credit_reg;
  reg  [3*CREDIT_W-1:0] lane_credit_reg;
  wire                  lanes_ok;
  wire                  credit_ok;

  assign lanes_ok = lane_credit_reg[0+:CREDIT_W] != {CREDIT_W{1'b0}} &&
      lane_credit_reg[CREDIT_W+:CREDIT_W] != {CREDIT_W{1'b0}} &&
      lane_credit_reg[2*CREDIT_W+:CREDIT_W] != {CREDIT_W{1'b0}};
  assign credit_ok = credit_reg != {CREDIT_W{1'b0}} && lanes_ok;

  // Start a gang packet only with credit for all of its beats on every lane
  // A lane starts on two of its words, so a later beat that waited for
  // another lane's credit would leave a gap inside that lane's packet.
  wire [CREDIT_W-1:0] share_credit;
  wire                share_ok;

  assign share_credit = {{(CREDIT_W - WORDS_W) {1'b0}}, cand_final_words};
  assign share_ok = !s_gang_leader || (credit_reg >= share_credit &&
      lane_credit_reg[0+:CREDIT_W] >= share_credit &&
      lane_credit_reg[CREDIT_W+:CREDIT_W] >= share_credit &&
      lane_credit_reg[2*CREDIT_W+:CREDIT_W] >= share_credit);

  // Stuck egress during an output drain
  // The packet in progress finishes without credit once the output is
  // disabled and no credit has come back for 1,024 cycles. Its remaining
  // words are read and dropped by the column reader, and a filler word ends
  // the packet at the port once one credit returns.
  reg  [STUCK_W-1:0] stuck_count_reg;
  reg                stuck_reg;
  reg                filler_pending_reg;
  wire               stuck_wait;
  wire               filler_fire;

  assign stuck_wait = !cfg_out_enable && cur_valid_reg && !credit_ok && !stuck_reg;

  // Decide this cycle's command
  // A word of a packet that is still being written is read only when the
  // export shows it written with the packet still open, which proves it is
  // not the last word.
  assign cur_ready = cur_complete_reg || cur_written > cur_index_reg;
  assign cur_last = cur_complete_reg && cur_index_reg == cur_words_reg - ONE_WORD;
  assign cur_fire = cur_valid_reg && cur_ready && (credit_ok || stuck_reg);
  assign filler_fire = !cur_valid_reg && filler_pending_reg && credit_ok;
  assign start = !cur_valid_reg && !filler_fire && cand_valid &&
      (cand_discard || (!cand_hold && cand_ready && credit_ok && share_ok));

  wire read_fire;
  wire stuck_end;

  assign read_fire = (cur_fire && !stuck_reg) || (start && !cand_discard) || filler_fire;
  assign stuck_end = cur_fire && cur_last && stuck_reg;

  // Hold the rest of a started packet
  always @(posedge clk) begin
    if (rst) begin
      cur_valid_reg <= 1'b0;
    end else if (cur_valid_reg) begin
      cur_valid_reg <= !(cur_fire && cur_last);
    end else begin
      cur_valid_reg <= start && !cand_last;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cur_sel_reg      <= {N{1'b0}};
      cur_row_reg      <= {ROW_W{1'b0}};
      cur_class_reg    <= {CLASS_W{1'b0}};
      cur_words_reg    <= {WORDS_W{1'b0}};
      cur_index_reg    <= {WORDS_W{1'b0}};
      cur_complete_reg <= 1'b0;
      cur_read_sel_reg <= {N{1'b0}};
      cur_free_sel_reg <= {N{1'b0}};
      cur_set_reg      <= 1'b0;
      cur_row_gang_reg <= 1'b0;
      cur_lane_pad_reg <= 4'd0;
    end else if (cur_valid_reg) begin
      if (cur_fire) begin
        cur_index_reg    <= cur_index_reg + ONE_WORD;
        cur_read_sel_reg <= cur_next_read_sel;
        if (cur_set_reg) begin
          cur_row_reg <= cur_next_row;
        end
      end
      if (cur_close && !cur_complete_reg) begin
        cur_words_reg    <= cur_close_words;
        cur_complete_reg <= 1'b1;
      end
    end else if (start) begin
      cur_sel_reg      <= cand_sel;
      cur_row_reg      <= cand_set ? cand_row | ROW_ONE : cand_row;
      cur_class_reg    <= choice_class;
      cur_words_reg    <= cand_final_words;
      cur_index_reg    <= ONE_WORD;
      cur_complete_reg <= cand_complete || cand_close;
      cur_read_sel_reg <= cand_read_sel;
      cur_free_sel_reg <= cand_free_sel;
      cur_set_reg      <= cand_set;
      cur_row_gang_reg <= cand_row_gang;
      cur_lane_pad_reg <= cand_lane_pad;
    end
  end

  // Follow the output enable at packet boundaries
  assign drain = cur_valid_reg ? drain_reg : !cfg_out_enable;

  always @(posedge clk) begin
    if (rst) begin
      drain_reg <= 1'b0;
    end else if (!cur_valid_reg) begin
      drain_reg <= !cfg_out_enable;
    end
  end

  // Time out a stuck egress port
  always @(posedge clk) begin
    if (rst) begin
      stuck_count_reg    <= {STUCK_W{1'b0}};
      stuck_reg          <= 1'b0;
      filler_pending_reg <= 1'b0;
    end else begin
      stuck_count_reg <= stuck_wait ? stuck_count_reg + 1'b1 : {STUCK_W{1'b0}};
      if (stuck_wait && stuck_count_reg == STUCK_LAST) begin
        stuck_reg <= 1'b1;
      end else if (stuck_end) begin
        stuck_reg <= 1'b0;
      end
      if (stuck_end) begin
        filler_pending_reg <= 1'b1;
      end else if (filler_fire) begin
        filler_pending_reg <= 1'b0;
      end
    end
  end

  // Count egress credits
  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= CREDIT_RESET;
    end else if (s_gang_member) begin
      credit_reg <= CREDIT_RESET;
    end else begin
      credit_reg <= credit_reg - {{(CREDIT_W - 1) {1'b0}}, read_fire} +
          {{(CREDIT_W - 2) {1'b0}}, s_eg_credit_return};
    end
  end

  // Report every egress credit home
  // A gang switch waits for this in all four columns of the group, because the
  // lane counts restart full when the group's credits change owner.
  reg egress_idle_reg;

  always @(posedge clk) begin
    if (rst) begin
      egress_idle_reg <= 1'b0;
    end else begin
      egress_idle_reg <= credit_reg == CREDIT_RESET && lane_credit_reg == {3{CREDIT_RESET}};
    end
  end

  assign m_egress_idle = egress_idle_reg;

  genvar lane;

  generate
    for (lane = 0; lane < 3; lane = lane + 1) begin : g_lane_credit
      always @(posedge clk) begin
        if (rst) begin
          lane_credit_reg[lane*CREDIT_W+:CREDIT_W] <= CREDIT_RESET;
        end else if (!s_gang_leader) begin
          lane_credit_reg[lane*CREDIT_W+:CREDIT_W] <= CREDIT_RESET;
        end else begin
          lane_credit_reg[lane*CREDIT_W+:CREDIT_W] <= lane_credit_reg[lane*CREDIT_W+:CREDIT_W] -
              {{(CREDIT_W - 1) {1'b0}}, read_fire} +
              {{(CREDIT_W - 2) {1'b0}}, s_gang_credit_return[lane*2+:2]};
        end
      end
    end
  endgenerate

  // Build the command
  reg [      N-1:0] cmd_sel_next;
  reg [      N-1:0] cmd_read_sel_next;
  reg [      N-1:0] cmd_free_sel_next;
  reg [        3:0] cmd_lane_pad_next;
  reg               cmd_row_gang_next;
  reg               cmd_op_next;
  reg [CLASS_W-1:0] cmd_class_next;
  reg               cmd_first_next;
  reg               cmd_last_next;
  reg [WORDS_W-1:0] cmd_words_next;
  reg               meta_valid_next;
  reg               meta_drop_next;
  reg               meta_filler_next;
  reg [  ROW_W-1:0] meta_row_next;
  reg               evt_discard_next;
  reg [ DISC_W-1:0] evt_reason_next;

  always @(*) begin
    cmd_sel_next      = {N{1'b0}};
    cmd_read_sel_next = {N{1'b0}};
    cmd_free_sel_next = {N{1'b0}};
    cmd_lane_pad_next = 4'd0;
    cmd_row_gang_next = 1'b0;
    cmd_op_next       = `MCQ_OP_READ;
    cmd_class_next    = cur_valid_reg ? cur_class_reg : choice_class;
    cmd_first_next    = 1'b0;
    cmd_last_next     = 1'b0;
    cmd_words_next    = cur_valid_reg ? cur_words_reg : cand_final_words;
    meta_valid_next   = 1'b0;
    meta_drop_next    = 1'b0;
    meta_filler_next  = 1'b0;
    meta_row_next     = cur_valid_reg ? cur_row_reg : cand_row;
    evt_discard_next  = 1'b0;
    evt_reason_next   = `MCQ_DISC_DISABLED;
    if (cur_fire) begin
      cmd_sel_next      = cur_sel_reg;
      cmd_read_sel_next = cur_read_sel_reg;
      cmd_free_sel_next = cur_free_sel_reg & {N{cur_last}};
      cmd_lane_pad_next = cur_lane_pad_reg & {4{cur_last}};
      cmd_row_gang_next = cur_row_gang_reg;
      cmd_last_next     = cur_last;
      meta_valid_next   = 1'b1;
      meta_drop_next    = stuck_reg;
      evt_discard_next  = stuck_end;
    end else if (filler_fire) begin
      cmd_last_next    = 1'b1;
      meta_valid_next  = 1'b1;
      meta_filler_next = 1'b1;
    end else if (start) begin
      cmd_sel_next      = cand_sel;
      cmd_read_sel_next = cand_sel;
      cmd_free_sel_next = cand_free_sel & {N{cand_last}};
      cmd_lane_pad_next = cand_lane_pad & {4{cand_last && !cand_discard}};
      cmd_row_gang_next = cand_row_gang;
      cmd_op_next       = cand_discard ? `MCQ_OP_DISCARD : `MCQ_OP_READ;
      cmd_first_next    = 1'b1;
      cmd_last_next     = cand_last;
      meta_valid_next   = !cand_discard;
      evt_discard_next  = cand_discard;
      evt_reason_next   = cand_reason;
    end else if (s_discard_valid) begin
      cmd_sel_next      = s_discard_sel;
      cmd_read_sel_next = s_discard_sel;
      cmd_free_sel_next = s_discard_free_sel;
      cmd_row_gang_next = s_discard_row_gang;
      cmd_op_next       = `MCQ_OP_DISCARD;
      cmd_class_next    = s_discard_class;
      cmd_first_next    = 1'b1;
      cmd_last_next     = 1'b1;
      cmd_words_next    = s_discard_words;
      evt_discard_next  = 1'b1;
      evt_reason_next   = s_discard_reason;
    end
  end

  // Register the command
  // The crosspoint sees a command two cycles after it is decided, so its
  // timeout request can still name a packet that is already discarded or
  // started for that long. The previous command is kept for that check.
  reg [      N-1:0] cmd_sel_reg;
  reg [      N-1:0] cmd_read_sel_reg;
  reg [      N-1:0] cmd_free_sel_reg;
  reg [        3:0] cmd_lane_pad_reg;
  reg               cmd_row_gang_reg;
  reg               cmd_op_reg;
  reg [CLASS_W-1:0] cmd_class_reg;
  reg               cmd_first_reg;
  reg               cmd_last_reg;
  reg [WORDS_W-1:0] cmd_words_reg;
  reg [      N-1:0] cmd_prev_sel_reg;
  reg [CLASS_W-1:0] cmd_prev_class_reg;
  reg               meta_valid_reg;
  reg               meta_drop_reg;
  reg               meta_filler_reg;
  reg [  ROW_W-1:0] meta_row_reg;
  reg               evt_discard_reg;
  reg [ DISC_W-1:0] evt_reason_reg;

  always @(posedge clk) begin
    if (rst) begin
      cmd_prev_sel_reg   <= {N{1'b0}};
      cmd_prev_class_reg <= {CLASS_W{1'b0}};
      cmd_sel_reg        <= {N{1'b0}};
      cmd_read_sel_reg   <= {N{1'b0}};
      cmd_free_sel_reg   <= {N{1'b0}};
      cmd_lane_pad_reg   <= 4'd0;
      cmd_row_gang_reg   <= 1'b0;
      cmd_op_reg         <= `MCQ_OP_READ;
      cmd_class_reg      <= {CLASS_W{1'b0}};
      cmd_first_reg      <= 1'b0;
      cmd_last_reg       <= 1'b0;
      cmd_words_reg      <= {WORDS_W{1'b0}};
      meta_valid_reg     <= 1'b0;
      meta_drop_reg      <= 1'b0;
      meta_filler_reg    <= 1'b0;
      meta_row_reg       <= {ROW_W{1'b0}};
      evt_discard_reg    <= 1'b0;
      evt_reason_reg     <= `MCQ_DISC_DISABLED;
    end else begin
      cmd_prev_sel_reg   <= cmd_sel_reg;
      cmd_prev_class_reg <= cmd_class_reg;
      cmd_sel_reg        <= cmd_sel_next;
      cmd_read_sel_reg   <= cmd_read_sel_next;
      cmd_free_sel_reg   <= cmd_free_sel_next;
      cmd_lane_pad_reg   <= cmd_lane_pad_next;
      cmd_row_gang_reg   <= cmd_row_gang_next;
      cmd_op_reg         <= cmd_op_next;
      cmd_class_reg      <= cmd_class_next;
      cmd_first_reg      <= cmd_first_next;
      cmd_last_reg       <= cmd_last_next;
      cmd_words_reg      <= cmd_words_next;
      meta_valid_reg     <= meta_valid_next;
      meta_drop_reg      <= meta_drop_next;
      meta_filler_reg    <= meta_filler_next;
      meta_row_reg       <= meta_row_next;
      evt_discard_reg    <= evt_discard_next;
      evt_reason_reg     <= evt_reason_next;
    end
  end

  assign m_start              = start;
  assign m_slot_idle          = !cur_fire && !filler_fire && !start;
  assign m_drain              = drain;
  assign m_cur_valid          = cur_valid_reg;
  assign m_cur_class          = cur_class_reg;
  assign m_cur_sel            = cur_sel_reg;
  assign m_cmd_sel            = cmd_read_sel_reg;
  assign m_cmd_lead_sel       = cmd_sel_reg;
  assign m_cmd_free_sel       = cmd_free_sel_reg;
  assign m_cmd_lane_pad       = cmd_lane_pad_reg;
  assign m_cmd_row_gang       = cmd_row_gang_reg;
  assign m_cmd_op             = cmd_op_reg;
  assign m_cmd_class          = cmd_class_reg;
  assign m_cmd_first          = cmd_first_reg;
  assign m_cmd_last           = cmd_last_reg;
  assign m_cmd_words          = cmd_words_reg;
  assign m_cmd_prev_sel       = cmd_prev_sel_reg;
  assign m_cmd_prev_class     = cmd_prev_class_reg;
  assign m_meta_valid         = meta_valid_reg;
  assign m_meta_drop          = meta_drop_reg;
  assign m_meta_filler        = meta_filler_reg;
  assign m_meta_row           = meta_row_reg;
  assign m_evt_discard        = evt_discard_reg;
  assign m_evt_discard_reason = evt_reason_reg;

endmodule
