// Output scheduler

`include "mcq_defs.vh"

module mcq_osched #(
    parameter NUM_PORTS = 32
) (
    input  wire                                         clk,
    input  wire                                         rst,
    input  wire [                        NUM_PORTS-1:0] s_push_valid,
    input  wire [           NUM_PORTS*`MCQ_CLASS_W-1:0] s_push_class,
    input  wire [             NUM_PORTS*`MCQ_TAG_W-1:0] s_push_tag,
    input  wire [           NUM_PORTS*`MCQ_WORDS_W-1:0] s_push_words,
    input  wire [           NUM_PORTS*`MCQ_UNITS_W-1:0] s_push_units,
    input  wire [                        NUM_PORTS-1:0] s_push_mark,
    input  wire [                        NUM_PORTS-1:0] s_push_errored,
    input  wire [                        NUM_PORTS-1:0] s_push_complete,
    input  wire [                        NUM_PORTS-1:0] s_prog_open_valid,
    input  wire [             NUM_PORTS*`MCQ_TAG_W-1:0] s_prog_open_tag,
    input  wire [           NUM_PORTS*`MCQ_WORDS_W-1:0] s_prog_open_words,
    input  wire [             NUM_PORTS*`MCQ_TAG_W-1:0] s_prog_done_tag,
    input  wire [           NUM_PORTS*`MCQ_WORDS_W-1:0] s_prog_done_words,
    input  wire [           NUM_PORTS*`MCQ_CLASSES-1:0] s_tmo_valid,
    input  wire [NUM_PORTS*`MCQ_CLASSES*`MCQ_TAG_W-1:0] s_tmo_tag,
    input  wire [                                  1:0] s_eg_credit_return,
    input  wire                                         cfg_ct_enable,
    input  wire [              `MCQ_COL_MODE_THR_W-1:0] cfg_ct_threshold,
    input  wire [      `MCQ_CLASSES*`MCQ_QUANTUM_W-1:0] cfg_quanta,
    input  wire                                         cfg_out_enable,
    input  wire [                        NUM_PORTS-1:0] ctl_row_discard,
    output wire [                        NUM_PORTS-1:0] m_cmd_sel,
    output wire                                         m_cmd_op,
    output wire [                     `MCQ_CLASS_W-1:0] m_cmd_class,
    output wire                                         m_cmd_first,
    output wire                                         m_cmd_last,
    output wire [                     `MCQ_WORDS_W-1:0] m_cmd_words,
    output wire                                         m_meta_valid,
    output wire                                         m_meta_first,
    output wire                                         m_meta_last,
    output wire                                         m_meta_drop,
    output wire                                         m_meta_filler,
    output wire [                $clog2(NUM_PORTS)-1:0] m_meta_row,
    output wire [                     `MCQ_CLASS_W-1:0] m_meta_class,
    output wire                                         m_evt_discard,
    output wire [                      `MCQ_DISC_W-1:0] m_evt_discard_reason
);

  localparam N = NUM_PORTS;
  localparam CLASSES = `MCQ_CLASSES;
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam TAG_W = `MCQ_TAG_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam UNITS_W = `MCQ_UNITS_W;
  localparam ROW_W = $clog2(N);
  localparam DISC_W = `MCQ_DISC_W;
  localparam WINDOWS = CLASSES * N;
  localparam CREDIT_W = `MCQ_EG_CREDIT_W;
  localparam [CREDIT_W-1:0] CREDIT_RESET = `MCQ_EG_FIFO_DEPTH;
  localparam [WORDS_W-1:0] ONE_WORD = 1;

  // Egress is taken as stuck after this many core cycles without credit
  localparam STUCK_W = 10;
  localparam [STUCK_W-1:0] STUCK_LAST = {STUCK_W{1'b1}};

  // The crosspoints apply the cut-through mode when they push
  wire unused_cfg;
  assign unused_cfg = &{1'b0, cfg_ct_enable, cfg_ct_threshold};

  // Tracker outputs per row
  wire [                N-1:0] push_done;
  wire [                N-1:0] close_valid;
  wire [        N*WORDS_W-1:0] close_words;
  wire [        N*WORDS_W-1:0] written;

  // Window heads, class k and row r at k*N+r
  wire [        CLASSES*N-1:0] window_push;
  wire [        CLASSES*N-1:0] pop;
  wire [        CLASSES*N-1:0] head_valid;
  wire [CLASSES*N*WORDS_W-1:0] head_words;
  wire [CLASSES*N*UNITS_W-1:0] head_units;
  wire [        CLASSES*N-1:0] head_mark;
  wire [        CLASSES*N-1:0] head_errored;
  wire [  CLASSES*N*TAG_W-1:0] head_tag;
  wire [        CLASSES*N-1:0] head_complete;
  wire [        CLASSES*N-1:0] stage_pop;
  wire [        CLASSES*N-1:0] side_pop;

  assign pop = stage_pop | side_pop;

  genvar row;
  genvar class_index;

  // Rows
  generate
    for (row = 0; row < N; row = row + 1) begin : g_row
      wire [WORDS_W-1:0] entry_words;
      wire               entry_complete;

      mcq_osched_tracker u_tracker (
          .clk              (clk),
          .rst              (rst),
          .s_push_valid     (s_push_valid[row]),
          .s_push_tag       (s_push_tag[row*TAG_W+:TAG_W]),
          .s_push_complete  (s_push_complete[row]),
          .s_prog_open_valid(s_prog_open_valid[row]),
          .s_prog_open_tag  (s_prog_open_tag[row*TAG_W+:TAG_W]),
          .s_prog_open_words(s_prog_open_words[row*WORDS_W+:WORDS_W]),
          .s_prog_done_tag  (s_prog_done_tag[row*TAG_W+:TAG_W]),
          .s_prog_done_words(s_prog_done_words[row*WORDS_W+:WORDS_W]),
          .m_push_done      (push_done[row]),
          .m_close_valid    (close_valid[row]),
          .m_close_words    (close_words[row*WORDS_W+:WORDS_W]),
          .m_written        (written[row*WORDS_W+:WORDS_W])
      );

      // Store a push that completed before it arrived as complete
      assign entry_complete = s_push_complete[row] || push_done[row];
      assign entry_words = push_done[row] ? s_prog_done_words[row*WORDS_W+:WORDS_W] :
          s_push_words[row*WORDS_W+:WORDS_W];

      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
        localparam INDEX = class_index * N + row;

        assign window_push[INDEX] = s_push_valid[row] &&
            s_push_class[row*CLASS_W+:CLASS_W] == class_index;

        mcq_osched_window u_window (
            .clk            (clk),
            .rst            (rst),
            .s_push_valid   (window_push[INDEX]),
            .s_push_tag     (s_push_tag[row*TAG_W+:TAG_W]),
            .s_push_words   (entry_words),
            .s_push_units   (s_push_units[row*UNITS_W+:UNITS_W]),
            .s_push_mark    (s_push_mark[row]),
            .s_push_errored (s_push_errored[row]),
            .s_push_complete(entry_complete),
            .s_close_valid  (close_valid[row]),
            .s_close_words  (close_words[row*WORDS_W+:WORDS_W]),
            .s_pop          (pop[INDEX]),
            .m_head_valid   (head_valid[INDEX]),
            .m_head_tag     (head_tag[INDEX*TAG_W+:TAG_W]),
            .m_head_words   (head_words[INDEX*WORDS_W+:WORDS_W]),
            .m_head_units   (head_units[INDEX*UNITS_W+:UNITS_W]),
            .m_head_mark    (head_mark[INDEX]),
            .m_head_errored (head_errored[INDEX]),
            .m_head_complete(head_complete[INDEX])
        );
      end
    end
  endgenerate

  // Next registers per class
  reg  [        CLASSES-1:0] next_valid_reg;
  reg  [      CLASSES*N-1:0] next_sel_reg;
  reg  [  CLASSES*ROW_W-1:0] next_row_reg;
  reg  [CLASSES*WORDS_W-1:0] next_words_reg;
  reg  [CLASSES*UNITS_W-1:0] next_units_reg;
  reg  [        CLASSES-1:0] next_mark_reg;
  reg  [        CLASSES-1:0] next_errored_reg;
  reg  [        CLASSES-1:0] next_complete_reg;
  reg  [  CLASSES*TAG_W-1:0] next_tag_reg;
  wire [        CLASSES-1:0] next_timeout_hit;
  wire [        CLASSES-1:0] next_hold;
  wire [        CLASSES-1:0] next_discard_row;
  wire [        CLASSES-1:0] next_discardable;

  // Output drain, taken at a packet boundary
  reg                        drain_reg;
  wire                       drain;

  wire [        CLASSES-1:0] consume;
  wire [        CLASSES-1:0] fill;
  wire [        CLASSES-1:0] pick_any;
  wire [        CLASSES-1:0] next_ready;
  wire [        CLASSES-1:0] first_ready;

  // Stage 1, round robin over rows per class
  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_stage1
      wire    [      N-1:0] request;
      wire    [      N-1:0] grant;
      reg     [  ROW_W-1:0] pick_row;
      reg     [WORDS_W-1:0] pick_words;
      reg     [UNITS_W-1:0] pick_units;
      reg                   pick_mark;
      reg                   pick_errored;
      reg                   pick_complete;
      reg                   pick_discard_row;
      reg     [  TAG_W-1:0] pick_tag;
      wire                  pick_hold;
      reg                   held_close;
      reg     [WORDS_W-1:0] held_close_words;
      reg     [WORDS_W-1:0] held_written;
      reg                   held_discard_row;
      reg                   held_tmo_valid;
      reg     [  TAG_W-1:0] held_tmo_tag;
      integer               pick_index;
      integer               held_index;

      assign request = head_valid[class_index*N+:N];
      assign pick_any[class_index] = request != {N{1'b0}};
      assign fill[class_index] = !next_valid_reg[class_index] || consume[class_index];
      assign stage_pop[class_index*N+:N] = grant & {N{fill[class_index]}};

      mcq_rr_arbiter #(
          .WIDTH(N)
      ) u_arbiter (
          .clk    (clk),
          .rst    (rst),
          .req    (request),
          .advance(fill[class_index]),
          .grant  (grant)
      );

      // Select the granted head
      always @(*) begin
        pick_index       = 0;
        pick_row         = {ROW_W{1'b0}};
        pick_words       = {WORDS_W{1'b0}};
        pick_units       = {UNITS_W{1'b0}};
        pick_mark        = 1'b0;
        pick_errored     = 1'b0;
        pick_complete    = 1'b0;
        pick_discard_row = 1'b0;
        pick_tag         = {TAG_W{1'b0}};
        for (pick_index = 0; pick_index < N; pick_index = pick_index + 1) begin
          if (grant[pick_index]) begin
            pick_row         = pick_row | pick_index[ROW_W-1:0];
            pick_words       = pick_words | head_words[(class_index*N+pick_index)*WORDS_W+:WORDS_W];
            pick_units       = pick_units | head_units[(class_index*N+pick_index)*UNITS_W+:UNITS_W];
            pick_mark        = pick_mark | head_mark[class_index*N+pick_index];
            pick_errored     = pick_errored | head_errored[class_index*N+pick_index];
            pick_complete    = pick_complete | head_complete[class_index*N+pick_index];
            pick_discard_row = pick_discard_row | ctl_row_discard[pick_index];
            pick_tag         = pick_tag | head_tag[(class_index*N+pick_index)*TAG_W+:TAG_W];
          end
        end
      end

      // Look up the held packet's row
      always @(*) begin
        held_index       = 0;
        held_close       = 1'b0;
        held_close_words = {WORDS_W{1'b0}};
        held_written     = {WORDS_W{1'b0}};
        held_discard_row = 1'b0;
        held_tmo_valid   = 1'b0;
        held_tmo_tag     = {TAG_W{1'b0}};
        for (held_index = 0; held_index < N; held_index = held_index + 1) begin
          if (next_sel_reg[class_index*N+held_index]) begin
            held_close = held_close | close_valid[held_index];
            held_close_words = held_close_words | close_words[held_index*WORDS_W+:WORDS_W];
            held_written = held_written | written[held_index*WORDS_W+:WORDS_W];
            held_discard_row = held_discard_row | ctl_row_discard[held_index];
            held_tmo_valid = held_tmo_valid | s_tmo_valid[held_index*CLASSES+class_index];
            held_tmo_tag = held_tmo_tag | s_tmo_tag[(held_index*CLASSES+class_index)*TAG_W+:TAG_W];
          end
        end
      end

      // Match a timeout request of the held packet's crosspoint
      // Only a complete packet is matched. The tag alone can name a younger
      // packet of the class, which the in-flight checks below exclude.
      assign next_timeout_hit[class_index] = next_valid_reg[class_index] &&
          next_complete_reg[class_index] && held_tmo_valid &&
          held_tmo_tag == next_tag_reg[class_index*TAG_W+:TAG_W];

      // Hold back an incomplete packet that will be discarded once complete
      assign pick_hold = (drain || pick_discard_row) && !pick_mark && !pick_complete;
      assign next_discard_row[class_index] = held_discard_row;
      assign next_hold[class_index] = (drain || held_discard_row) && !next_mark_reg[class_index] &&
          !next_complete_reg[class_index] && !held_close;

      assign next_discardable[class_index] = next_valid_reg[class_index] &&
          (next_mark_reg[class_index] || ((drain || held_discard_row) && next_complete_reg[class_index]));

      assign next_ready[class_index] = (next_valid_reg[class_index] && !consume[class_index] &&
          !next_hold[class_index]) || (fill[class_index] && pick_any[class_index] && !pick_hold);
      assign first_ready[class_index] = next_complete_reg[class_index] ||
          held_written != {WORDS_W{1'b0}};

      // Load the pick, or close the held packet
      always @(posedge clk) begin
        if (rst) begin
          next_valid_reg[class_index] <= 1'b0;
          next_sel_reg[class_index*N+:N] <= {N{1'b0}};
        end else if (fill[class_index]) begin
          next_valid_reg[class_index] <= pick_any[class_index];
          next_sel_reg[class_index*N+:N] <= grant;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          next_row_reg[class_index*ROW_W+:ROW_W]       <= {ROW_W{1'b0}};
          next_words_reg[class_index*WORDS_W+:WORDS_W] <= {WORDS_W{1'b0}};
          next_units_reg[class_index*UNITS_W+:UNITS_W] <= {UNITS_W{1'b0}};
          next_mark_reg[class_index]                   <= 1'b0;
          next_errored_reg[class_index]                <= 1'b0;
          next_complete_reg[class_index]               <= 1'b0;
          next_tag_reg[class_index*TAG_W+:TAG_W]       <= {TAG_W{1'b0}};
        end else if (fill[class_index]) begin
          next_row_reg[class_index*ROW_W+:ROW_W]       <= pick_row;
          next_words_reg[class_index*WORDS_W+:WORDS_W] <= pick_words;
          next_units_reg[class_index*UNITS_W+:UNITS_W] <= pick_units;
          next_mark_reg[class_index]                   <= pick_mark;
          next_errored_reg[class_index]                <= pick_errored;
          next_complete_reg[class_index]               <= pick_complete;
          next_tag_reg[class_index*TAG_W+:TAG_W]       <= pick_tag;
        end else if (held_close && !next_complete_reg[class_index]) begin
          next_words_reg[class_index*WORDS_W+:WORDS_W] <= held_close_words;
          next_complete_reg[class_index]               <= 1'b1;
        end
      end
    end
  endgenerate

  // Stage 2, class pick
  wire               choice_valid;
  wire [CLASS_W-1:0] choice_class;
  wire               start;
  wire [CLASSES-1:0] backlog;

  // Count a class as backlogged while a push for it is on its way
  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_backlog
      assign backlog[class_index] = next_valid_reg[class_index] || pick_any[class_index] ||
          window_push[class_index*N+:N] != {N{1'b0}};
    end
  endgenerate

  mcq_osched_class u_class (
      .clk           (clk),
      .rst           (rst),
      .cfg_quanta    (cfg_quanta),
      .s_ready       (next_ready),
      .s_backlog     (backlog),
      .s_take        (start),
      .s_take_units  (next_units_reg[choice_class*UNITS_W+:UNITS_W]),
      .m_choice_valid(choice_valid),
      .m_choice_class(choice_class)
  );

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

  assign cand_valid = choice_valid && next_valid_reg[choice_class];
  assign cand_sel = next_sel_reg[choice_class*N+:N];
  assign cand_row = next_row_reg[choice_class*ROW_W+:ROW_W];
  assign cand_words = next_words_reg[choice_class*WORDS_W+:WORDS_W];
  assign cand_mark = next_mark_reg[choice_class];
  assign cand_errored = next_errored_reg[choice_class];
  assign cand_complete = next_complete_reg[choice_class];
  assign cand_ready = first_ready[choice_class];
  assign cand_hold = next_hold[choice_class];

  // Discard a marked candidate, or a complete one of a drained output or row
  assign cand_discard = cand_mark || ((drain || next_discard_row[choice_class]) &&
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
        cur_close       = cur_close | close_valid[lookup];
        cur_close_words = cur_close_words | close_words[lookup*WORDS_W+:WORDS_W];
        cur_written     = cur_written | written[lookup*WORDS_W+:WORDS_W];
      end
      if (cand_sel[lookup]) begin
        cand_close       = cand_close | close_valid[lookup];
        cand_close_words = cand_close_words | close_words[lookup*WORDS_W+:WORDS_W];
      end
    end
  end

  // Take the final length of a candidate that closes this cycle
  // A discard that starts in the cycle of the close frees this many words,
  // not the declared words of an early push.
  assign cand_final_words = (cand_close && !cand_complete) ? cand_close_words : cand_words;

  // Egress credit
  reg  [CREDIT_W-1:0] credit_reg;
  wire                credit_ok;

  assign credit_ok = credit_reg != {CREDIT_W{1'b0}};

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
      (cand_discard || (!cand_hold && cand_ready && credit_ok));

  // Commands of the last two cycles
  // The crosspoint sees a command two cycles after it is decided, so its
  // timeout request can still name a packet that is already discarded or
  // started for that long.
  reg  [      N-1:0] cmd_sel_reg;
  reg  [CLASS_W-1:0] cmd_class_reg;
  reg  [      N-1:0] cmd_prev_sel_reg;
  reg  [CLASS_W-1:0] cmd_prev_class_reg;

  // Discard from a next register in an idle slot
  // This frees a discard that waits behind a packet stalled for credit. It
  // is skipped while the packet in progress is of the same crosspoint and
  // class, which the crosspoint must free first. A timed-out packet is also
  // skipped while it is the candidate with no packet in progress, or while a
  // command of its crosspoint and class is in flight. A candidate behind a
  // packet in progress is not protected, because that packet can wait for
  // egress credit without bound.
  wire [CLASSES-1:0] next_side_request;
  wire [CLASSES-1:0] next_side_grant;
  wire               next_side_fire;
  wire               slot_idle;

  assign slot_idle = !cur_fire && !filler_fire && !start;

  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_next_side
      wire [N-1:0] held_sel;
      wire         held_current;
      wire         held_in_flight;
      wire         held_chosen;

      assign held_sel = next_sel_reg[class_index*N+:N];
      assign held_current = cur_valid_reg && cur_class_reg == class_index &&
          (cur_sel_reg & held_sel) != {N{1'b0}};
      assign held_in_flight = (cmd_class_reg == class_index &&
          (cmd_sel_reg & held_sel) != {N{1'b0}}) || (cmd_prev_class_reg == class_index &&
          (cmd_prev_sel_reg & held_sel) != {N{1'b0}});
      assign held_chosen = choice_valid && choice_class == class_index && !cur_valid_reg;
      assign next_side_request[class_index] = !held_current &&
          (next_discardable[class_index] ||
          (next_timeout_hit[class_index] && !held_chosen && !held_in_flight));
    end
  endgenerate

  assign next_side_grant = next_side_request & (~next_side_request + {{(CLASSES - 1) {1'b0}}, 1'b1});
  assign next_side_fire = slot_idle && next_side_request != {CLASSES{1'b0}};

  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_consume
      assign consume[class_index] = (start && choice_class == class_index) ||
          (next_side_fire && next_side_grant[class_index]);
    end
  endgenerate

  // Select the granted next register
  reg     [      N-1:0] next_side_sel;
  reg     [CLASS_W-1:0] next_side_class;
  reg     [WORDS_W-1:0] next_side_words;
  reg     [ DISC_W-1:0] next_side_reason;
  integer               next_side_index;

  always @(*) begin
    next_side_index  = 0;
    next_side_sel    = {N{1'b0}};
    next_side_class  = {CLASS_W{1'b0}};
    next_side_words  = {WORDS_W{1'b0}};
    next_side_reason = {DISC_W{1'b0}};
    for (
        next_side_index = 0; next_side_index < CLASSES; next_side_index = next_side_index + 1
    ) begin
      if (next_side_grant[next_side_index]) begin
        next_side_sel = next_side_sel | next_sel_reg[next_side_index*N+:N];
        next_side_class = next_side_class | next_side_index[CLASS_W-1:0];
        next_side_words = next_side_words | next_words_reg[next_side_index*WORDS_W+:WORDS_W];
        next_side_reason = next_side_reason | (next_mark_reg[next_side_index] ?
            (next_errored_reg[next_side_index] ? `MCQ_DISC_ERRORED : `MCQ_DISC_MARKED) :
            drain ? `MCQ_DISC_DISABLED :
            next_discard_row[next_side_index] ? `MCQ_DISC_DRAIN : `MCQ_DISC_TIMEOUT);
      end
    end
  end

  wire read_fire;
  wire stuck_end;

  assign read_fire = (cur_fire && !stuck_reg) || (start && !cand_discard) || filler_fire;
  assign stuck_end = cur_fire && cur_last && stuck_reg;

  // Side discards in idle command slots
  // A window head waiting to be discarded is freed here when its class's
  // next register is busy. It is skipped while a packet of the same
  // crosspoint and class is chosen, in progress or in a command of the last
  // two cycles, because the crosspoint frees its packets of a class in order.
  wire [WINDOWS-1:0] side_want;
  wire [WINDOWS-1:0] side_request;
  wire [WINDOWS-1:0] side_grant;
  wire               side_any;
  wire               side_fire;
  reg  [      N-1:0] side_sel;
  reg  [CLASS_W-1:0] side_class;
  reg  [WORDS_W-1:0] side_words;
  reg  [ DISC_W-1:0] side_reason;

  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_side_class
      for (row = 0; row < N; row = row + 1) begin : g_side_row
        localparam INDEX = class_index * N + row;
        wire timeout_hit;
        wire busy;

        assign timeout_hit = s_tmo_valid[row*CLASSES+class_index] &&
            s_tmo_tag[(row*CLASSES+class_index)*TAG_W+:TAG_W] == head_tag[INDEX*TAG_W+:TAG_W];
        assign busy = fill[class_index] ||
            (next_valid_reg[class_index] && next_sel_reg[INDEX]) ||
            (cur_valid_reg && cur_class_reg == class_index && cur_sel_reg[row]) ||
            (cmd_class_reg == class_index && cmd_sel_reg[row]) ||
            (cmd_prev_class_reg == class_index && cmd_prev_sel_reg[row]);
        assign side_want[INDEX] = head_valid[INDEX] && head_complete[INDEX] &&
            (head_mark[INDEX] || drain || ctl_row_discard[row] || timeout_hit);
        assign side_request[INDEX] = side_want[INDEX] && !busy;
      end
    end
  endgenerate

  mcq_rr_arbiter #(
      .WIDTH(WINDOWS)
  ) u_side_arbiter (
      .clk    (clk),
      .rst    (rst),
      .req    (side_request),
      .advance(side_fire),
      .grant  (side_grant)
  );

  assign side_any  = side_request != {WINDOWS{1'b0}};
  assign side_fire = side_any && slot_idle && !next_side_fire;
  assign side_pop  = side_grant & {WINDOWS{side_fire}};

  // Select the granted head
  integer side_class_index;
  integer side_row_index;
  integer side_index;

  always @(*) begin
    side_class_index = 0;
    side_row_index   = 0;
    side_index       = 0;
    side_sel         = {N{1'b0}};
    side_class       = {CLASS_W{1'b0}};
    side_words       = {WORDS_W{1'b0}};
    side_reason      = {DISC_W{1'b0}};
    for (
        side_class_index = 0; side_class_index < CLASSES; side_class_index = side_class_index + 1
    ) begin
      for (side_row_index = 0; side_row_index < N; side_row_index = side_row_index + 1) begin
        side_index = side_class_index * N + side_row_index;
        if (side_grant[side_index]) begin
          side_sel[side_row_index] = 1'b1;
          side_class = side_class | side_class_index[CLASS_W-1:0];
          side_words = side_words | head_words[side_index*WORDS_W+:WORDS_W];
          side_reason = side_reason | (head_mark[side_index] ?
              (head_errored[side_index] ? `MCQ_DISC_ERRORED : `MCQ_DISC_MARKED) :
              drain ? `MCQ_DISC_DISABLED :
              ctl_row_discard[side_row_index] ? `MCQ_DISC_DRAIN : `MCQ_DISC_TIMEOUT);
        end
      end
    end
  end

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
    end else if (cur_valid_reg) begin
      if (cur_fire) begin
        cur_index_reg <= cur_index_reg + ONE_WORD;
      end
      if (cur_close && !cur_complete_reg) begin
        cur_words_reg    <= cur_close_words;
        cur_complete_reg <= 1'b1;
      end
    end else if (start) begin
      cur_sel_reg      <= cand_sel;
      cur_row_reg      <= cand_row;
      cur_class_reg    <= choice_class;
      cur_words_reg    <= cand_final_words;
      cur_index_reg    <= ONE_WORD;
      cur_complete_reg <= cand_complete || cand_close;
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
    end else begin
      credit_reg <= credit_reg - {{(CREDIT_W - 1) {1'b0}}, read_fire} +
          {{(CREDIT_W - 2) {1'b0}}, s_eg_credit_return};
    end
  end

  // Build the command
  reg [      N-1:0] cmd_sel_next;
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
    cmd_sel_next     = {N{1'b0}};
    cmd_op_next      = `MCQ_OP_READ;
    cmd_class_next   = cur_valid_reg ? cur_class_reg : choice_class;
    cmd_first_next   = 1'b0;
    cmd_last_next    = 1'b0;
    cmd_words_next   = cur_valid_reg ? cur_words_reg : cand_final_words;
    meta_valid_next  = 1'b0;
    meta_drop_next   = 1'b0;
    meta_filler_next = 1'b0;
    meta_row_next    = cur_valid_reg ? cur_row_reg : cand_row;
    evt_discard_next = 1'b0;
    evt_reason_next  = `MCQ_DISC_DISABLED;
    if (cur_fire) begin
      cmd_sel_next     = cur_sel_reg;
      cmd_last_next    = cur_last;
      meta_valid_next  = 1'b1;
      meta_drop_next   = stuck_reg;
      evt_discard_next = stuck_end;
    end else if (filler_fire) begin
      cmd_last_next    = 1'b1;
      meta_valid_next  = 1'b1;
      meta_filler_next = 1'b1;
    end else if (start) begin
      cmd_sel_next     = cand_sel;
      cmd_op_next      = cand_discard ? `MCQ_OP_DISCARD : `MCQ_OP_READ;
      cmd_first_next   = 1'b1;
      cmd_last_next    = cand_last;
      meta_valid_next  = !cand_discard;
      evt_discard_next = cand_discard;
      evt_reason_next  = cand_reason;
    end else if (next_side_fire) begin
      cmd_sel_next     = next_side_sel;
      cmd_op_next      = `MCQ_OP_DISCARD;
      cmd_class_next   = next_side_class;
      cmd_first_next   = 1'b1;
      cmd_last_next    = 1'b1;
      cmd_words_next   = next_side_words;
      evt_discard_next = 1'b1;
      evt_reason_next  = next_side_reason;
    end else if (side_fire) begin
      cmd_sel_next     = side_sel;
      cmd_op_next      = `MCQ_OP_DISCARD;
      cmd_class_next   = side_class;
      cmd_first_next   = 1'b1;
      cmd_last_next    = 1'b1;
      cmd_words_next   = side_words;
      evt_discard_next = 1'b1;
      evt_reason_next  = side_reason;
    end
  end

  // Register the command
  reg               cmd_op_reg;
  reg               cmd_first_reg;
  reg               cmd_last_reg;
  reg [WORDS_W-1:0] cmd_words_reg;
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

  assign m_cmd_sel            = cmd_sel_reg;
  assign m_cmd_op             = cmd_op_reg;
  assign m_cmd_class          = cmd_class_reg;
  assign m_cmd_first          = cmd_first_reg;
  assign m_cmd_last           = cmd_last_reg;
  assign m_cmd_words          = cmd_words_reg;
  assign m_meta_valid         = meta_valid_reg;
  assign m_meta_first         = cmd_first_reg;
  assign m_meta_last          = cmd_last_reg;
  assign m_meta_drop          = meta_drop_reg;
  assign m_meta_filler        = meta_filler_reg;
  assign m_meta_row           = meta_row_reg;
  assign m_meta_class         = cmd_class_reg;
  assign m_evt_discard        = evt_discard_reg;
  assign m_evt_discard_reason = evt_reason_reg;

endmodule
