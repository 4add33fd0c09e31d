// Output scheduler side discards

`include "mcq_defs.vh"

module mcq_osched_side #(
    parameter NUM_PORTS = 32
) (
    input  wire                                           clk,
    input  wire                                           rst,
    input  wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_head_valid,
    input  wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_head_stored,
    input  wire [`MCQ_CLASSES*NUM_PORTS*`MCQ_WORDS_W-1:0] s_head_words,
    input  wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_head_mark,
    input  wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_head_errored,
    input  wire [  `MCQ_CLASSES*NUM_PORTS*`MCQ_TAG_W-1:0] s_head_tag,
    input  wire [             NUM_PORTS*`MCQ_CLASSES-1:0] s_tmo_valid,
    input  wire [  NUM_PORTS*`MCQ_CLASSES*`MCQ_TAG_W-1:0] s_tmo_tag,
    input  wire [                          NUM_PORTS-1:0] ctl_row_discard,
    input  wire                                           s_drain,
    input  wire [                       `MCQ_CLASSES-1:0] s_next_valid,
    input  wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_next_sel,
    input  wire [          `MCQ_CLASSES*`MCQ_WORDS_W-1:0] s_next_words,
    input  wire [                       `MCQ_CLASSES-1:0] s_next_mark,
    input  wire [                       `MCQ_CLASSES-1:0] s_next_errored,
    input  wire [                       `MCQ_CLASSES-1:0] s_next_timeout_hit,
    input  wire [                       `MCQ_CLASSES-1:0] s_next_discard_row,
    input  wire [                       `MCQ_CLASSES-1:0] s_next_discardable,
    input  wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_next_free_sel,
    input  wire [                       `MCQ_CLASSES-1:0] s_next_row_gang,
    input  wire [                          NUM_PORTS-1:0] s_set_rows,
    input  wire [                          NUM_PORTS-1:0] s_row_gang,
    input  wire                                           s_choice_valid,
    input  wire [                       `MCQ_CLASS_W-1:0] s_choice_class,
    input  wire                                           s_cur_valid,
    input  wire [                       `MCQ_CLASS_W-1:0] s_cur_class,
    input  wire [                          NUM_PORTS-1:0] s_cur_sel,
    input  wire [                          NUM_PORTS-1:0] s_cmd_sel,
    input  wire [                       `MCQ_CLASS_W-1:0] s_cmd_class,
    input  wire [                          NUM_PORTS-1:0] s_cmd_prev_sel,
    input  wire [                       `MCQ_CLASS_W-1:0] s_cmd_prev_class,
    input  wire                                           s_slot_idle,
    output wire [                       `MCQ_CLASSES-1:0] m_next_consume,
    output wire [             `MCQ_CLASSES*NUM_PORTS-1:0] m_pop,
    output wire                                           m_discard_valid,
    output wire [                          NUM_PORTS-1:0] m_discard_sel,
    output wire [                       `MCQ_CLASS_W-1:0] m_discard_class,
    output wire [                       `MCQ_WORDS_W-1:0] m_discard_words,
    output wire [                        `MCQ_DISC_W-1:0] m_discard_reason,
    output wire [                          NUM_PORTS-1:0] m_discard_free_sel,
    output wire                                           m_discard_row_gang
);

  localparam N = NUM_PORTS;
  localparam CLASSES = `MCQ_CLASSES;
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam TAG_W = `MCQ_TAG_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam DISC_W = `MCQ_DISC_W;
  localparam WINDOWS = CLASSES * N;

  genvar class_index;
  genvar row;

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

  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_next_side
      wire [N-1:0] held_sel;
      wire         held_current;
      wire         held_in_flight;
      wire         held_chosen;

      assign held_sel = s_next_sel[class_index*N+:N];
      assign held_current = s_cur_valid && s_cur_class == class_index &&
          (s_cur_sel & held_sel) != {N{1'b0}};
      assign held_in_flight = (s_cmd_class == class_index &&
          (s_cmd_sel & held_sel) != {N{1'b0}}) || (s_cmd_prev_class == class_index &&
          (s_cmd_prev_sel & held_sel) != {N{1'b0}});
      assign held_chosen = s_choice_valid && s_choice_class == class_index && !s_cur_valid;
      assign next_side_request[class_index] = !held_current &&
          (s_next_discardable[class_index] ||
          (s_next_timeout_hit[class_index] && !held_chosen && !held_in_flight));
    end
  endgenerate

  assign next_side_grant = next_side_request & (~next_side_request + {{(CLASSES - 1) {1'b0}}, 1'b1});
  assign next_side_fire = s_slot_idle && next_side_request != {CLASSES{1'b0}};
  assign m_next_consume = next_side_grant & {CLASSES{next_side_fire}};

  // Select the granted next register
  reg     [      N-1:0] next_side_sel;
  reg     [CLASS_W-1:0] next_side_class;
  reg     [WORDS_W-1:0] next_side_words;
  reg     [ DISC_W-1:0] next_side_reason;
  reg     [      N-1:0] next_side_free_sel;
  reg                   next_side_row_gang;
  integer               next_side_index;

  always @(*) begin
    next_side_index    = 0;
    next_side_sel      = {N{1'b0}};
    next_side_free_sel = {N{1'b0}};
    next_side_row_gang = 1'b0;
    next_side_class    = {CLASS_W{1'b0}};
    next_side_words    = {WORDS_W{1'b0}};
    next_side_reason   = {DISC_W{1'b0}};
    for (
        next_side_index = 0; next_side_index < CLASSES; next_side_index = next_side_index + 1
    ) begin
      if (next_side_grant[next_side_index]) begin
        next_side_sel = next_side_sel | s_next_sel[next_side_index*N+:N];
        next_side_free_sel = next_side_free_sel | s_next_free_sel[next_side_index*N+:N];
        next_side_row_gang = next_side_row_gang | s_next_row_gang[next_side_index];
        next_side_class = next_side_class | next_side_index[CLASS_W-1:0];
        next_side_words = next_side_words | s_next_words[next_side_index*WORDS_W+:WORDS_W];
        next_side_reason = next_side_reason | (s_next_mark[next_side_index] ?
            (s_next_errored[next_side_index] ? `MCQ_DISC_ERRORED : `MCQ_DISC_MARKED) :
            s_drain ? `MCQ_DISC_DISABLED :
            s_next_discard_row[next_side_index] ? `MCQ_DISC_DRAIN : `MCQ_DISC_TIMEOUT);
      end
    end
  end

  // Window heads to discard
  // A window head waiting to be discarded is freed here when its class's
  // next register is full and waiting. It is skipped while a packet of the
  // same crosspoint and class is chosen, in progress or in a command of the
  // last two cycles, because the crosspoint frees its packets of a class in
  // order. A side discard fires only when no next register is consumed, so
  // a full next register also means that stage one takes no head of the
  // class in that cycle.
  wire [WINDOWS-1:0] side_reason;
  wire [WINDOWS-1:0] side_free;
  wire [WINDOWS-1:0] side_request;
  wire [WINDOWS-1:0] side_grant;

  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_side_class
      for (row = 0; row < N; row = row + 1) begin : g_side_row
        localparam INDEX = class_index * N + row;
        wire timeout_hit;

        assign timeout_hit = s_tmo_valid[row*CLASSES+class_index] &&
            s_tmo_tag[(row*CLASSES+class_index)*TAG_W+:TAG_W] == s_head_tag[INDEX*TAG_W+:TAG_W];
        assign side_reason[INDEX] = s_head_mark[INDEX] || s_drain || ctl_row_discard[row] ||
            timeout_hit;
        assign side_free[INDEX] = s_next_valid[class_index] && !s_next_sel[INDEX] &&
            !(s_cur_valid && s_cur_class == class_index && s_cur_sel[row]) &&
            !(s_cmd_class == class_index && s_cmd_sel[row]) &&
            !(s_cmd_prev_class == class_index && s_cmd_prev_sel[row]);
      end
    end
  endgenerate

  // Pick a head one cycle ahead and check it again when it fires
  // The pick takes heads that were complete before this cycle, and it
  // leaves out the head picked last, which may fire in this cycle.
  reg                side_valid_reg;
  reg  [WINDOWS-1:0] side_grant_reg;
  reg  [      N-1:0] side_sel_reg;
  reg  [CLASS_W-1:0] side_class_reg;
  reg  [WORDS_W-1:0] side_words_reg;
  reg                side_mark_reg;
  reg                side_errored_reg;
  wire               side_ok;
  wire               side_fire;
  wire               side_hold;

  assign side_request = s_head_valid & s_head_stored & side_reason & side_free & ~side_grant_reg;

  // Pick by round robin, moving past each head that fires
  mcq_rr_arbiter #(
      .WIDTH(WINDOWS)
  ) u_side_arbiter (
      .clk    (clk),
      .rst    (rst),
      .req    (side_request),
      .advance(side_fire),
      .served (side_grant_reg),
      .grant  (side_grant)
  );

  assign side_ok = side_valid_reg && (side_grant_reg & side_reason & side_free) != {WINDOWS{1'b0}};
  assign side_fire = side_ok && s_slot_idle && !next_side_fire;
  assign side_hold = side_ok && !side_fire;
  assign m_pop = side_grant_reg & {WINDOWS{side_fire}};

  // Select the granted head
  reg     [      N-1:0] pick_sel;
  reg     [CLASS_W-1:0] pick_class;
  reg     [WORDS_W-1:0] pick_words;
  reg                   pick_mark;
  reg                   pick_errored;
  integer               pick_class_index;
  integer               pick_row_index;
  integer               pick_index;

  always @(*) begin
    pick_class_index = 0;
    pick_row_index   = 0;
    pick_index       = 0;
    pick_sel         = {N{1'b0}};
    pick_class       = {CLASS_W{1'b0}};
    pick_words       = {WORDS_W{1'b0}};
    pick_mark        = 1'b0;
    pick_errored     = 1'b0;
    for (
        pick_class_index = 0; pick_class_index < CLASSES; pick_class_index = pick_class_index + 1
    ) begin
      for (pick_row_index = 0; pick_row_index < N; pick_row_index = pick_row_index + 1) begin
        pick_index = pick_class_index * N + pick_row_index;
        if (side_grant[pick_index]) begin
          pick_sel[pick_row_index] = 1'b1;
          pick_class = pick_class | pick_class_index[CLASS_W-1:0];
          pick_words = pick_words | s_head_words[pick_index*WORDS_W+:WORDS_W];
          pick_mark = pick_mark | s_head_mark[pick_index];
          pick_errored = pick_errored | s_head_errored[pick_index];
        end
      end
    end
  end

  // Keep the pick until it fires or no longer applies
  always @(posedge clk) begin
    if (rst) begin
      side_valid_reg <= 1'b0;
      side_grant_reg <= {WINDOWS{1'b0}};
    end else if (!side_hold) begin
      side_valid_reg <= side_request != {WINDOWS{1'b0}};
      side_grant_reg <= side_grant;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      side_sel_reg     <= {N{1'b0}};
      side_class_reg   <= {CLASS_W{1'b0}};
      side_words_reg   <= {WORDS_W{1'b0}};
      side_mark_reg    <= 1'b0;
      side_errored_reg <= 1'b0;
    end else if (!side_hold) begin
      side_sel_reg     <= pick_sel;
      side_class_reg   <= pick_class;
      side_words_reg   <= pick_words;
      side_mark_reg    <= pick_mark;
      side_errored_reg <= pick_errored;
    end
  end

  // Give the reason as it stands in the firing cycle
  reg                  side_discard_row;
  wire    [DISC_W-1:0] side_reason_code;
  integer              side_row_index;

  always @(*) begin
    side_row_index   = 0;
    side_discard_row = 1'b0;
    for (side_row_index = 0; side_row_index < N; side_row_index = side_row_index + 1) begin
      if (side_sel_reg[side_row_index]) begin
        side_discard_row = side_discard_row | ctl_row_discard[side_row_index];
      end
    end
  end

  assign side_reason_code = side_mark_reg ?
      (side_errored_reg ? `MCQ_DISC_ERRORED : `MCQ_DISC_MARKED) :
      s_drain ? `MCQ_DISC_DISABLED : side_discard_row ? `MCQ_DISC_DRAIN : `MCQ_DISC_TIMEOUT;

  // Widen the registered pick to its set
  wire [N-1:0] side_free_sel;
  wire         side_row_gang;

  generate
    for (row = 0; row < N; row = row + 1) begin : g_side_set
      localparam LEAD = row - row % 4;

      assign side_free_sel[row] = side_sel_reg[row] || (s_set_rows[row] && side_sel_reg[LEAD]);
    end
  endgenerate

  assign side_row_gang = (side_sel_reg & s_row_gang) != {N{1'b0}};

  // Merge the two discard sources, next registers first
  assign m_discard_valid = next_side_fire || side_fire;
  assign m_discard_sel = next_side_fire ? next_side_sel : side_sel_reg;
  assign m_discard_class = next_side_fire ? next_side_class : side_class_reg;
  assign m_discard_words = next_side_fire ? next_side_words : side_words_reg;
  assign m_discard_reason = next_side_fire ? next_side_reason : side_reason_code;
  assign m_discard_free_sel = next_side_fire ? next_side_free_sel : side_free_sel;
  assign m_discard_row_gang = next_side_fire ? next_side_row_gang : side_row_gang;

endmodule
