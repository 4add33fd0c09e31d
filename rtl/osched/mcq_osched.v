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
    input  wire [                        NUM_PORTS-1:0] cfg_row_gang,
    input  wire                                         cfg_col_gang,
    input  wire [                                  1:0] cfg_col_lane,
    input  wire [                                  5:0] s_gang_credit_return,
    output wire [                        NUM_PORTS-1:0] m_cmd_sel,
    output wire [                        NUM_PORTS-1:0] m_cmd_free_sel,
    output wire                                         m_cmd_op,
    output wire [                     `MCQ_CLASS_W-1:0] m_cmd_class,
    output wire                                         m_cmd_first,
    output wire                                         m_cmd_last,
    output wire [                     `MCQ_WORDS_W-1:0] m_cmd_words,
    output wire [                                  3:0] m_cmd_lane_pad,
    output wire                                         m_cmd_row_gang,
    output wire                                         m_meta_valid,
    output wire                                         m_meta_first,
    output wire                                         m_meta_last,
    output wire                                         m_meta_drop,
    output wire                                         m_meta_filler,
    output wire [                $clog2(NUM_PORTS)-1:0] m_meta_row,
    output wire [                     `MCQ_CLASS_W-1:0] m_meta_class,
    output wire                                         m_evt_discard,
    output wire [                      `MCQ_DISC_W-1:0] m_evt_discard_reason,
    output wire                                         m_egress_idle
);

  localparam N = NUM_PORTS;
  localparam CLASSES = `MCQ_CLASSES;
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam TAG_W = `MCQ_TAG_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam UNITS_W = `MCQ_UNITS_W;
  localparam ROW_W = $clog2(N);
  localparam DISC_W = `MCQ_DISC_W;

  // The crosspoints apply the cut-through mode when they push
  wire unused_cfg;
  assign unused_cfg = &{1'b0, cfg_ct_enable, cfg_ct_threshold};

  // Rows and columns that can be ganged, in whole groups of four
  localparam GROUPS = N / 4;
  localparam GANG_ROWS = 4 * GROUPS;
  localparam [0:0] CAN_GANG = GROUPS != 0;

  // Register the gang settings
  // Every new gang term is decoded here, so that none of it sits on the
  // stage-one, class-pick or command paths. A group changes only while its
  // rows and columns are empty, so the added cycle is never seen.
  reg  [N-1:0] row_gang_reg;
  reg  [N-1:0] set_rows_reg;
  reg  [N-1:0] store_forward_reg;
  reg          gang_leader_reg;
  reg          gang_member_reg;
  wire [N-1:0] gang_row_mask;
  wire [N-1:0] row_gang;
  wire         col_gang;

  genvar row;
  genvar class_index;

  generate
    for (row = 0; row < N; row = row + 1) begin : g_gang_row
      assign gang_row_mask[row] = row < GANG_ROWS;
    end
  endgenerate

  assign row_gang = cfg_row_gang & gang_row_mask;
  assign col_gang = cfg_col_gang && CAN_GANG;

  always @(posedge clk) begin
    if (rst) begin
      row_gang_reg      <= {N{1'b0}};
      set_rows_reg      <= {N{1'b0}};
      store_forward_reg <= {N{1'b0}};
      gang_leader_reg   <= 1'b0;
      gang_member_reg   <= 1'b0;
    end else begin
      row_gang_reg      <= row_gang;
      set_rows_reg      <= row_gang & {N{!col_gang}};
      store_forward_reg <= ~row_gang & {N{col_gang && cfg_col_lane == 2'd0}};
      gang_leader_reg   <= col_gang && cfg_col_lane == 2'd0;
      gang_member_reg   <= col_gang && cfg_col_lane != 2'd0;
    end
  end

  // Send a port row's packet to an output gang store-and-forward
  // Its progress is hidden, so that no word is read before the packet is
  // complete, whatever the crosspoint pushed.
  wire [N*WORDS_W-1:0] prog_open_words;

  generate
    for (row = 0; row < N; row = row + 1) begin : g_progress
      assign prog_open_words[row*WORDS_W+:WORDS_W] = s_prog_open_words[row*WORDS_W+:WORDS_W] &
          {WORDS_W{!store_forward_reg[row]}};
    end
  endgenerate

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
  wire [        CLASSES*N-1:0] head_stored;
  wire [        CLASSES*N-1:0] stage_pop;
  wire [        CLASSES*N-1:0] side_pop;

  assign pop = stage_pop | side_pop;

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
          .s_prog_open_words(prog_open_words[row*WORDS_W+:WORDS_W]),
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
            .m_head_complete(head_complete[INDEX]),
            .m_head_stored  (head_stored[INDEX])
        );
      end
    end
  endgenerate

  // Stage 1 and next registers
  wire [        CLASSES-1:0] consume;
  wire [        CLASSES-1:0] pick_any;
  wire [        CLASSES-1:0] next_valid_reg;
  wire [      CLASSES*N-1:0] next_sel_reg;
  wire [  CLASSES*ROW_W-1:0] next_row_reg;
  wire [CLASSES*WORDS_W-1:0] next_words_reg;
  wire [CLASSES*UNITS_W-1:0] next_units_reg;
  wire [        CLASSES-1:0] next_mark_reg;
  wire [        CLASSES-1:0] next_errored_reg;
  wire [        CLASSES-1:0] next_complete_reg;
  wire [        CLASSES-1:0] next_timeout_hit;
  wire [        CLASSES-1:0] next_hold;
  wire [        CLASSES-1:0] next_discard_row;
  wire [        CLASSES-1:0] next_discardable;
  wire [        CLASSES-1:0] next_ready;
  wire [        CLASSES-1:0] first_ready;
  wire                       drain;

  mcq_osched_next #(
      .NUM_PORTS(N)
  ) u_next (
      .clk               (clk),
      .rst               (rst),
      .s_head_valid      (head_valid),
      .s_head_words      (head_words),
      .s_head_units      (head_units),
      .s_head_mark       (head_mark),
      .s_head_errored    (head_errored),
      .s_head_complete   (head_complete),
      .s_head_tag        (head_tag),
      .s_close_valid     (close_valid),
      .s_close_words     (close_words),
      .s_written         (written),
      .s_tmo_valid       (s_tmo_valid),
      .s_tmo_tag         (s_tmo_tag),
      .ctl_row_discard   (ctl_row_discard),
      .s_drain           (drain),
      .s_consume         (consume),
      .m_pop             (stage_pop),
      .m_pick_any        (pick_any),
      .m_next_valid      (next_valid_reg),
      .m_next_sel        (next_sel_reg),
      .m_next_row        (next_row_reg),
      .m_next_words      (next_words_reg),
      .m_next_units      (next_units_reg),
      .m_next_mark       (next_mark_reg),
      .m_next_errored    (next_errored_reg),
      .m_next_complete   (next_complete_reg),
      .m_next_timeout_hit(next_timeout_hit),
      .m_next_hold       (next_hold),
      .m_next_discard_row(next_discard_row),
      .m_next_discardable(next_discardable),
      .m_next_ready      (next_ready),
      .m_first_ready     (first_ready)
  );

  // Gang facts of each next register
  // A packet of an input gang in a port column frees the slices of all four
  // rows of its set. The pad lanes of an output gang's last beat are the
  // lanes above (W - 1) mod 4, with W = ceil(units / 8) words.
  wire [CLASSES*N-1:0] next_free_sel;
  wire [  CLASSES-1:0] next_row_gang;
  wire [CLASSES*4-1:0] next_lane_pad;

  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_next_gang
      wire [N-1:0] held_sel;
      wire [  1:0] last_lane;

      assign held_sel = next_sel_reg[class_index*N+:N];
      assign next_row_gang[class_index] = (held_sel & row_gang_reg) != {N{1'b0}};
      assign last_lane = next_units_reg[class_index*UNITS_W+3+:2] -
          {1'b0, next_units_reg[class_index*UNITS_W+:3] == 3'd0};
      assign next_lane_pad[class_index*4+:4] = {
        last_lane < 2'd3, last_lane < 2'd2, last_lane < 2'd1, 1'b0
      } & {4{gang_leader_reg}};

      for (row = 0; row < N; row = row + 1) begin : g_set_row
        localparam LEAD = row - row % 4;

        assign next_free_sel[class_index*N+row] = held_sel[row] ||
            (set_rows_reg[row] && held_sel[LEAD]);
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

  // Side discards
  wire               slot_idle;
  wire               cur_valid;
  wire [CLASS_W-1:0] cur_class;
  wire [      N-1:0] cur_sel;
  wire [      N-1:0] cmd_sel;
  wire [CLASS_W-1:0] cmd_class;
  wire [      N-1:0] cmd_prev_sel;
  wire [CLASS_W-1:0] cmd_prev_class;
  wire [CLASSES-1:0] next_side_consume;
  wire               discard_valid;
  wire [      N-1:0] discard_sel;
  wire [CLASS_W-1:0] discard_class;
  wire [WORDS_W-1:0] discard_words;
  wire [ DISC_W-1:0] discard_reason;
  wire [      N-1:0] discard_free_sel;
  wire               discard_row_gang;
  wire [      N-1:0] cmd_lead_sel;

  mcq_osched_side #(
      .NUM_PORTS(N)
  ) u_side (
      .clk               (clk),
      .rst               (rst),
      .s_head_valid      (head_valid),
      .s_head_stored     (head_stored),
      .s_head_words      (head_words),
      .s_head_mark       (head_mark),
      .s_head_errored    (head_errored),
      .s_head_tag        (head_tag),
      .s_tmo_valid       (s_tmo_valid),
      .s_tmo_tag         (s_tmo_tag),
      .ctl_row_discard   (ctl_row_discard),
      .s_drain           (drain),
      .s_next_valid      (next_valid_reg),
      .s_next_sel        (next_sel_reg),
      .s_next_words      (next_words_reg),
      .s_next_mark       (next_mark_reg),
      .s_next_errored    (next_errored_reg),
      .s_next_timeout_hit(next_timeout_hit),
      .s_next_discard_row(next_discard_row),
      .s_next_discardable(next_discardable),
      .s_next_free_sel   (next_free_sel),
      .s_next_row_gang   (next_row_gang),
      .s_set_rows        (set_rows_reg),
      .s_row_gang        (row_gang_reg),
      .s_choice_valid    (choice_valid),
      .s_choice_class    (choice_class),
      .s_cur_valid       (cur_valid),
      .s_cur_class       (cur_class),
      .s_cur_sel         (cur_sel),
      .s_cmd_sel         (cmd_lead_sel),
      .s_cmd_class       (cmd_class),
      .s_cmd_prev_sel    (cmd_prev_sel),
      .s_cmd_prev_class  (cmd_prev_class),
      .s_slot_idle       (slot_idle),
      .m_next_consume    (next_side_consume),
      .m_pop             (side_pop),
      .m_discard_valid   (discard_valid),
      .m_discard_sel     (discard_sel),
      .m_discard_class   (discard_class),
      .m_discard_words   (discard_words),
      .m_discard_reason  (discard_reason),
      .m_discard_free_sel(discard_free_sel),
      .m_discard_row_gang(discard_row_gang)
  );

  // Free a next register on a start or a discard
  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_consume
      assign consume[class_index] = (start && choice_class == class_index) ||
          next_side_consume[class_index];
    end
  endgenerate

  // Commands
  wire cmd_first;
  wire cmd_last;

  mcq_osched_cmd #(
      .NUM_PORTS(N)
  ) u_cmd (
      .clk                 (clk),
      .rst                 (rst),
      .s_choice_valid      (choice_valid),
      .s_choice_class      (choice_class),
      .s_next_valid        (next_valid_reg),
      .s_next_sel          (next_sel_reg),
      .s_next_row          (next_row_reg),
      .s_next_words        (next_words_reg),
      .s_next_mark         (next_mark_reg),
      .s_next_errored      (next_errored_reg),
      .s_next_complete     (next_complete_reg),
      .s_next_hold         (next_hold),
      .s_next_discard_row  (next_discard_row),
      .s_next_free_sel     (next_free_sel),
      .s_next_row_gang     (next_row_gang),
      .s_next_lane_pad     (next_lane_pad),
      .s_first_ready       (first_ready),
      .s_close_valid       (close_valid),
      .s_close_words       (close_words),
      .s_written           (written),
      .s_discard_valid     (discard_valid),
      .s_discard_sel       (discard_sel),
      .s_discard_class     (discard_class),
      .s_discard_words     (discard_words),
      .s_discard_reason    (discard_reason),
      .s_discard_free_sel  (discard_free_sel),
      .s_discard_row_gang  (discard_row_gang),
      .s_eg_credit_return  (s_eg_credit_return),
      .s_gang_credit_return(s_gang_credit_return),
      .s_set_rows          (set_rows_reg),
      .s_gang_leader       (gang_leader_reg),
      .s_gang_member       (gang_member_reg),
      .cfg_out_enable      (cfg_out_enable),
      .m_start             (start),
      .m_slot_idle         (slot_idle),
      .m_drain             (drain),
      .m_cur_valid         (cur_valid),
      .m_cur_class         (cur_class),
      .m_cur_sel           (cur_sel),
      .m_cmd_sel           (cmd_sel),
      .m_cmd_lead_sel      (cmd_lead_sel),
      .m_cmd_free_sel      (m_cmd_free_sel),
      .m_cmd_op            (m_cmd_op),
      .m_cmd_class         (cmd_class),
      .m_cmd_first         (cmd_first),
      .m_cmd_last          (cmd_last),
      .m_cmd_words         (m_cmd_words),
      .m_cmd_lane_pad      (m_cmd_lane_pad),
      .m_cmd_row_gang      (m_cmd_row_gang),
      .m_cmd_prev_sel      (cmd_prev_sel),
      .m_cmd_prev_class    (cmd_prev_class),
      .m_meta_valid        (m_meta_valid),
      .m_meta_drop         (m_meta_drop),
      .m_meta_filler       (m_meta_filler),
      .m_meta_row          (m_meta_row),
      .m_evt_discard       (m_evt_discard),
      .m_evt_discard_reason(m_evt_discard_reason),
      .m_egress_idle       (m_egress_idle)
  );

  assign m_cmd_sel    = cmd_sel;
  assign m_cmd_class  = cmd_class;
  assign m_cmd_first  = cmd_first;
  assign m_cmd_last   = cmd_last;
  assign m_meta_first = cmd_first;
  assign m_meta_last  = cmd_last;
  assign m_meta_class = cmd_class;

endmodule
