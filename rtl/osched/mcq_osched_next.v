// Output scheduler stage one and next registers

`include "mcq_defs.vh"

module mcq_osched_next #(
    parameter NUM_PORTS = 32
) (
    input  wire                                           clk,
    input  wire                                           rst,
    input  wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_head_valid,
    input  wire [`MCQ_CLASSES*NUM_PORTS*`MCQ_WORDS_W-1:0] s_head_words,
    input  wire [`MCQ_CLASSES*NUM_PORTS*`MCQ_UNITS_W-1:0] s_head_units,
    input  wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_head_mark,
    input  wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_head_errored,
    input  wire [             `MCQ_CLASSES*NUM_PORTS-1:0] s_head_complete,
    input  wire [  `MCQ_CLASSES*NUM_PORTS*`MCQ_TAG_W-1:0] s_head_tag,
    input  wire [                          NUM_PORTS-1:0] s_close_valid,
    input  wire [             NUM_PORTS*`MCQ_WORDS_W-1:0] s_close_words,
    input  wire [             NUM_PORTS*`MCQ_WORDS_W-1:0] s_written,
    input  wire [             NUM_PORTS*`MCQ_CLASSES-1:0] s_tmo_valid,
    input  wire [  NUM_PORTS*`MCQ_CLASSES*`MCQ_TAG_W-1:0] s_tmo_tag,
    input  wire [                          NUM_PORTS-1:0] ctl_row_discard,
    input  wire                                           s_drain,
    input  wire [                       `MCQ_CLASSES-1:0] s_consume,
    output wire [             `MCQ_CLASSES*NUM_PORTS-1:0] m_pop,
    output wire [                       `MCQ_CLASSES-1:0] m_pick_any,
    output wire [                       `MCQ_CLASSES-1:0] m_next_valid,
    output wire [             `MCQ_CLASSES*NUM_PORTS-1:0] m_next_sel,
    output wire [     `MCQ_CLASSES*$clog2(NUM_PORTS)-1:0] m_next_row,
    output wire [          `MCQ_CLASSES*`MCQ_WORDS_W-1:0] m_next_words,
    output wire [          `MCQ_CLASSES*`MCQ_UNITS_W-1:0] m_next_units,
    output wire [                       `MCQ_CLASSES-1:0] m_next_mark,
    output wire [                       `MCQ_CLASSES-1:0] m_next_errored,
    output wire [                       `MCQ_CLASSES-1:0] m_next_complete,
    output wire [                       `MCQ_CLASSES-1:0] m_next_timeout_hit,
    output wire [                       `MCQ_CLASSES-1:0] m_next_hold,
    output wire [                       `MCQ_CLASSES-1:0] m_next_discard_row,
    output wire [                       `MCQ_CLASSES-1:0] m_next_discardable,
    output wire [                       `MCQ_CLASSES-1:0] m_next_ready,
    output wire [                       `MCQ_CLASSES-1:0] m_first_ready
);

  localparam N = NUM_PORTS;
  localparam CLASSES = `MCQ_CLASSES;
  localparam TAG_W = `MCQ_TAG_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam UNITS_W = `MCQ_UNITS_W;
  localparam ROW_W = $clog2(N);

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

  wire [        CLASSES-1:0] consume;
  wire [        CLASSES-1:0] fill;
  wire [        CLASSES-1:0] pick_any;
  wire [        CLASSES-1:0] next_ready;
  wire [        CLASSES-1:0] first_ready;
  wire                       drain;

  assign consume = s_consume;
  assign drain   = s_drain;

  genvar class_index;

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

      assign request = s_head_valid[class_index*N+:N];
      assign pick_any[class_index] = request != {N{1'b0}};
      assign fill[class_index] = !next_valid_reg[class_index] || consume[class_index];
      assign m_pop[class_index*N+:N] = grant & {N{fill[class_index]}};

      mcq_rr_arbiter #(
          .WIDTH(N)
      ) u_arbiter (
          .clk    (clk),
          .rst    (rst),
          .req    (request),
          .advance(fill[class_index]),
          .served (grant),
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
            pick_row = pick_row | pick_index[ROW_W-1:0];
            pick_words = pick_words | s_head_words[(class_index*N+pick_index)*WORDS_W+:WORDS_W];
            pick_units = pick_units | s_head_units[(class_index*N+pick_index)*UNITS_W+:UNITS_W];
            pick_mark = pick_mark | s_head_mark[class_index*N+pick_index];
            pick_errored = pick_errored | s_head_errored[class_index*N+pick_index];
            pick_complete = pick_complete | s_head_complete[class_index*N+pick_index];
            pick_discard_row = pick_discard_row | ctl_row_discard[pick_index];
            pick_tag = pick_tag | s_head_tag[(class_index*N+pick_index)*TAG_W+:TAG_W];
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
            held_close = held_close | s_close_valid[held_index];
            held_close_words = held_close_words | s_close_words[held_index*WORDS_W+:WORDS_W];
            held_written = held_written | s_written[held_index*WORDS_W+:WORDS_W];
            held_discard_row = held_discard_row | ctl_row_discard[held_index];
            held_tmo_valid = held_tmo_valid | s_tmo_valid[held_index*CLASSES+class_index];
            held_tmo_tag = held_tmo_tag | s_tmo_tag[(held_index*CLASSES+class_index)*TAG_W+:TAG_W];
          end
        end
      end

      // Match a timeout request of the held packet's crosspoint
      // Only a complete packet is matched. The tag alone can name a younger
      // packet of the class, which the in-flight checks exclude.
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

  assign m_pick_any         = pick_any;
  assign m_next_valid       = next_valid_reg;
  assign m_next_sel         = next_sel_reg;
  assign m_next_row         = next_row_reg;
  assign m_next_words       = next_words_reg;
  assign m_next_units       = next_units_reg;
  assign m_next_mark        = next_mark_reg;
  assign m_next_errored     = next_errored_reg;
  assign m_next_complete    = next_complete_reg;
  assign m_next_timeout_hit = next_timeout_hit;
  assign m_next_hold        = next_hold;
  assign m_next_discard_row = next_discard_row;
  assign m_next_discardable = next_discardable;
  assign m_next_ready       = next_ready;
  assign m_first_ready      = first_ready;

endmodule
