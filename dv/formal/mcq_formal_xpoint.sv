// Crosspoint proof harness

`include "mcq_defs.vh"

module mcq_formal_xpoint (
    input wire                           clk,
    input wire                           in_valid,
    input wire                           in_sel,
    input wire [       `MCQ_CLASS_W-1:0] in_class,
    input wire [       `MCQ_UNITS_W-1:0] in_units,
    input wire                           in_mark,
    input wire                           in_cut,
    input wire                           in_error,
    input wire                           in_ct_enable,
    input wire [`MCQ_COL_MODE_THR_W-1:0] in_ct_threshold,
    input wire                           in_apply,
    input wire                           in_drain_discard,
    input wire                           in_hol_tick,
    input wire                           in_age_tick,
    input wire [     `MCQ_TIMEOUT_W-1:0] in_hol_timeout,
    input wire                           in_cmd_valid,
    input wire                           in_cmd_op,
    input wire                           in_cmd_class,
    input wire                           in_cmd_last,
    input wire [       `MCQ_WORDS_W-1:0] in_cmd_words
);

  localparam CLASSES = `MCQ_CLASSES;
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam UNITS_W = `MCQ_UNITS_W;
  localparam TAG_W = `MCQ_TAG_W;
  localparam ADDR_W = `MCQ_XP_ADDR_W;
  localparam USED_W = `MCQ_XP_USED_W;
  localparam CREDIT_W = `MCQ_WIN_CREDIT_W;
  localparam DESC_ENTRY_W = `MCQ_DESC_W + TAG_W;

  // Two classes of REGION_WORDS words each, class 1 right above class 0
  localparam CLASSES_USED = 2;
  localparam [WORDS_W-1:0] REGION_WORDS = `MCQ_FORMAL_REGION_WORDS;
  localparam SLOTS = REGION_WORDS;
  localparam SLOT_W = $clog2(SLOTS);
  localparam COUNT_W = 4;
  localparam SUM_W = 8;
  localparam BASE_W = ADDR_W - SLOT_W;
  localparam [UNITS_W-1:0] MAX_UNITS = 80;
  localparam ENTRY_W = TAG_W + 2 + UNITS_W;
  localparam ENTRY_ERROR = UNITS_W;
  localparam ENTRY_MARK = UNITS_W + 1;
  localparam ENTRY_TAG = UNITS_W + 2;

  // Reset for the first two cycles
  reg  [1:0] reset_count_reg = 2'd0;
  wire       rst;

  always @(posedge clk) begin
    if (reset_count_reg != 2'd2) begin
      reset_count_reg <= reset_count_reg + 2'd1;
    end
  end

  assign rst = reset_count_reg != 2'd2;

  // Words of a length in 4-byte units
  function automatic [WORDS_W-1:0] words_of;
    input [UNITS_W-1:0] units;
    reg [UNITS_W:0] rounded;
    begin
      rounded  = {1'b0, units} + 8'd7;
      words_of = rounded[UNITS_W:3];
    end
  endfunction

  // Row bus driver
  reg                      row_open_reg;
  reg                      row_taken_reg;
  reg  [      CLASS_W-1:0] row_class_reg;
  reg  [      WORDS_W-1:0] row_words_reg;
  reg  [      UNITS_W-1:0] row_units_reg;
  reg                      row_sel_reg;
  reg                      row_mark_reg;
  reg  [      WORDS_W-1:0] row_count_reg;
  reg  [        TAG_W-1:0] tag_reg;
  reg  [      WORDS_W-1:0] done_words_reg;
  reg                      viol_expect_reg;
  reg  [              2:0] history_reg;

  wire                     row_valid;
  wire                     row_first;
  wire                     row_last;
  wire [      CLASS_W-1:0] row_class;
  wire [      WORDS_W-1:0] row_words;
  wire [      UNITS_W-1:0] row_units;
  wire                     row_mark;
  wire                     row_sel;
  wire                     row_error;
  wire [      WORDS_W-1:0] count_now;
  wire [      WORDS_W-1:0] header_words;
  wire                     open_taken;
  wire [        TAG_W-1:0] open_tag;
  wire                     first_here;
  wire                     fits;
  wire                     take_first;
  wire                     take_word;
  wire                     take_end;
  wire [      UNITS_W-1:0] end_units;
  wire [      ENTRY_W-1:0] end_entry;
  wire [CLASSES_USED*COUNT_W-1:0] class_occupancy;

  assign header_words = words_of(in_units);
  assign row_valid = in_valid && !rst;
  assign row_first = !row_open_reg;
  assign row_class = row_open_reg ? row_class_reg : in_class;
  assign row_words = row_open_reg ? row_words_reg : header_words;
  assign row_units = row_open_reg ? row_units_reg : in_units;
  assign row_mark = row_open_reg ? row_mark_reg : in_mark;
  assign row_sel = row_open_reg ? row_sel_reg : in_sel;
  assign count_now = row_open_reg ? row_count_reg + 1'b1 : {{(WORDS_W - 1) {1'b0}}, 1'b1};
  assign row_last = count_now == row_words || in_cut;
  assign row_error = row_last && (in_error || count_now != row_words);
  assign open_taken = row_open_reg && row_taken_reg;
  assign open_tag = tag_reg - 1'b1;

  // Refuse a first word larger than the free words of its class
  assign first_here = row_valid && row_first && row_sel;
  assign fits = {1'b0, header_words} <= {1'b0, REGION_WORDS} - {1'b0, class_occupancy[in_class[0]*COUNT_W+:COUNT_W]};
  assign take_first = first_here && fits;
  assign take_word = take_first || (row_valid && open_taken);
  assign take_end = take_word && row_last;
  assign end_units = count_now == row_words ? row_units : {count_now[WORDS_W-2:0], 3'd0};
  assign end_entry = {row_first ? tag_reg : open_tag, row_mark, row_error, end_units};

  always @(posedge clk) begin
    if (rst) begin
      row_open_reg    <= 1'b0;
      row_taken_reg   <= 1'b0;
      row_count_reg   <= {WORDS_W{1'b0}};
      tag_reg         <= {TAG_W{1'b0}};
      done_words_reg  <= {WORDS_W{1'b0}};
      viol_expect_reg <= 1'b0;
      history_reg     <= 3'd0;
    end else begin
      if (row_valid) begin
        row_open_reg  <= !row_last;
        row_count_reg <= count_now;
      end
      if (row_valid && row_first) begin
        row_taken_reg <= take_first;
        row_class_reg <= in_class;
        row_words_reg <= header_words;
        row_units_reg <= in_units;
        row_sel_reg   <= in_sel;
        row_mark_reg  <= in_mark;
      end
      // Keep the classes of the last three packets taken
      if (take_first) begin
        tag_reg     <= tag_reg + 1'b1;
        history_reg <= {history_reg[1:0], in_class[0]};
      end
      if (take_end) begin
        done_words_reg <= count_now;
      end
      viol_expect_reg <= first_here && !fits;
    end
  end

  // Progress export as expected, two cycles after the open record
  wire [        TAG_W-1:0] done_tag;
  reg  [              1:0] export_open_valid_reg;
  reg  [      2*TAG_W-1:0] export_open_tag_reg;
  reg  [    2*WORDS_W-1:0] export_open_words_reg;
  reg  [      2*TAG_W-1:0] export_done_tag_reg;
  reg  [    2*WORDS_W-1:0] export_done_words_reg;

  assign done_tag = tag_reg - 1'b1 - {{(TAG_W - 1) {1'b0}}, open_taken};

  always @(posedge clk) begin
    if (rst) begin
      export_open_valid_reg <= 2'b00;
      export_open_tag_reg   <= {(2 * TAG_W) {1'b0}};
      export_open_words_reg <= {(2 * WORDS_W) {1'b0}};
      export_done_tag_reg   <= {(2 * TAG_W) {1'b1}};
      export_done_words_reg <= {(2 * WORDS_W) {1'b0}};
    end else begin
      export_open_valid_reg <= {export_open_valid_reg[0], open_taken};
      export_open_tag_reg   <= {export_open_tag_reg[0+:TAG_W], open_tag};
      export_open_words_reg <= {export_open_words_reg[0+:WORDS_W], row_count_reg};
      export_done_tag_reg   <= {export_done_tag_reg[0+:TAG_W], done_tag};
      export_done_words_reg <= {export_done_words_reg[0+:WORDS_W], done_words_reg};
    end
  end

  // Packet rules of the row bus
  // Header fields hold for the whole packet, a length is 4 to 320 bytes in
  // units, and a packet cut short ends with its error flag set.
  always @(*) begin
    if (!rst && row_valid && row_first) begin
      assume (in_units != {UNITS_W{1'b0}});
      assume (in_units <= MAX_UNITS);
      assume (in_class < CLASSES_USED);
    end
  end

  // Command as the crosspoint applies it, one cycle after the scheduler
  reg                command_valid_reg;
  reg                command_op_reg;
  reg                command_class_reg;
  reg                command_last_reg;
  reg  [WORDS_W-1:0] command_words_reg;
  wire [WORDS_W-1:0] command_free;

  assign command_free = command_op_reg == `MCQ_OP_DISCARD ? command_words_reg :
      {{(WORDS_W - 1) {1'b0}}, 1'b1};

  // Scheduler view of the open packet, from the push and progress export
  reg                track_open_reg;
  reg  [  TAG_W-1:0] track_tag_reg;
  reg                track_class_reg;
  reg  [WORDS_W-1:0] track_written_reg;

  // Crosspoint outputs
  wire               m_push_valid;
  wire [CLASS_W-1:0] m_push_class;
  wire [  TAG_W-1:0] m_push_tag;
  wire [WORDS_W-1:0] m_push_words;
  wire [UNITS_W-1:0] m_push_units;
  wire               m_push_mark;
  wire               m_push_errored;
  wire               m_push_complete;
  wire               m_prog_open_valid;
  wire [  TAG_W-1:0] m_prog_open_tag;
  wire [WORDS_W-1:0] m_prog_open_words;
  wire [  TAG_W-1:0] m_prog_done_tag;
  wire [WORDS_W-1:0] m_prog_done_words;
  wire               m_dep_valid;
  wire [CLASS_W-1:0] m_dep_class;
  wire               m_evt_credit_viol;
  wire               m_empty;

  wire               open_hit;
  wire               done_hit;
  wire               close_now;
  wire               push_incomplete;
  wire               push_open_hit;
  wire               push_done_hit;

  assign open_hit = m_prog_open_valid && m_prog_open_tag == track_tag_reg;
  assign done_hit = !open_hit && m_prog_done_tag == track_tag_reg;
  assign close_now = track_open_reg && done_hit;
  assign push_incomplete = m_push_valid && !m_push_complete;
  assign push_open_hit = m_prog_open_valid && m_prog_open_tag == m_push_tag;
  assign push_done_hit = !push_open_hit && m_prog_done_tag == m_push_tag;

  always @(posedge clk) begin
    if (rst) begin
      track_open_reg    <= 1'b0;
      track_tag_reg     <= {TAG_W{1'b0}};
      track_class_reg   <= 1'b0;
      track_written_reg <= {WORDS_W{1'b0}};
    end else if (push_incomplete) begin
      track_open_reg    <= !push_done_hit;
      track_tag_reg     <= m_push_tag;
      track_class_reg   <= m_push_class[0];
      track_written_reg <= push_open_hit ? m_prog_open_words : {WORDS_W{1'b0}};
    end else if (close_now) begin
      track_open_reg <= 1'b0;
    end else if (track_open_reg && open_hit) begin
      track_written_reg <= m_prog_open_words;
    end
  end

  // Ledger and scheduler state of each class
  wire [CLASSES_USED-1:0] can_read;
  wire [CLASSES_USED-1:0] can_discard;
  wire [CLASSES_USED-1:0] head_first;
  wire [CLASSES_USED-1:0] head_last;
  wire [CLASSES_USED*WORDS_W-1:0] head_words;
  wire [CLASSES_USED-1:0] class_read;
  wire [CLASSES_USED-1:0] class_discard;

  // Scheduler commands within its contract
  wire               cmd_valid;
  wire               cmd_op;
  wire [CLASS_W-1:0] cmd_class;
  wire               cmd_first;
  wire               cmd_last;
  wire [WORDS_W-1:0] cmd_words;
  wire               cmd_free;
  wire               apply;

  assign cmd_op = in_cmd_op;
  assign cmd_class = {{(CLASS_W - 1) {1'b0}}, in_cmd_class};
  assign cmd_valid = !rst && in_cmd_valid &&
      (cmd_op == `MCQ_OP_READ ? can_read[in_cmd_class] : can_discard[in_cmd_class]);
  assign cmd_first = head_first[in_cmd_class];
  assign cmd_last = cmd_op == `MCQ_OP_READ ? head_last[in_cmd_class] : in_cmd_last;
  assign cmd_words = cmd_op == `MCQ_OP_DISCARD ? head_words[in_cmd_class*WORDS_W+:WORDS_W] :
      in_cmd_words;

  // Free the head packet on its last command or a discard, as a port row does
  assign cmd_free = cmd_valid && (cmd_last || cmd_op == `MCQ_OP_DISCARD);

  always @(posedge clk) begin
    if (rst) begin
      command_valid_reg <= 1'b0;
    end else begin
      command_valid_reg <= cmd_valid;
    end
    command_op_reg    <= cmd_op;
    command_class_reg <= in_cmd_class;
    command_last_reg  <= cmd_last;
    command_words_reg <= cmd_words;
  end

  // Crosspoint under proof
  assign apply = in_apply && !rst;

  mcq_xpoint u_xpoint (
      .clk                (clk),
      .rst                (rst),
      .s_row_valid        (row_valid),
      .s_row_sel          (row_sel),
      .s_row_first        (row_first),
      .s_row_last         (row_last),
      .s_row_data         ({`MCQ_CODE_W{1'b0}}),
      .s_row_class        (row_class),
      .s_row_words        (row_words),
      .s_row_units        (row_units),
      .s_row_mark         (row_mark),
      .s_row_error        (row_error),
      .s_row_stamp        ({`MCQ_TIME_W{1'b0}}),
      .s_row_stamped      (1'b0),
      .s_row_beat_first   (1'b0),
      .s_row_beat_last    (1'b0),
      .s_row_beats        (2'd0),
      .cfg_mode           (`MCQ_MODE_TWO),
      .cfg_base           ({7'd0, 7'd0, ADDR_W'(REGION_WORDS), 7'd0}),
      .cfg_size           ({8'd0, 8'd0, USED_W'(REGION_WORDS), USED_W'(REGION_WORDS)}),
      .cfg_ct_enable      (in_ct_enable),
      .cfg_ct_threshold   (in_ct_threshold),
      .cfg_row_gang       (1'b0),
      .cfg_row_lane       (2'd0),
      .cfg_col_gang       (1'b0),
      .cfg_col_lane       (2'd0),
      .s_apply            (apply),
      .s_drain_discard    (in_drain_discard),
      .s_hol_tick         (in_hol_tick),
      .s_age_tick         (in_age_tick),
      .cfg_hol_timeout    (in_hol_timeout),
      .cfg_mark_enable    (1'b0),
      .cfg_mark_threshold ({`MCQ_MARK_THRS_W{1'b0}}),
      .s_inject_arm       (1'b0),
      .s_inject_target    (2'd0),
      .s_inject_lane      (2'd0),
      .s_inject_double    (1'b0),
      .s_inject_generation(1'b0),
      .s_cmd_valid        (cmd_valid),
      .s_cmd_op           (cmd_op),
      .s_cmd_class        (cmd_class),
      .s_cmd_first        (cmd_first),
      .s_cmd_last         (cmd_last),
      .s_cmd_words        (cmd_words),
      .s_cmd_free         (cmd_free),
      .s_set_clear        (1'b0),
      .m_push_valid       (m_push_valid),
      .m_push_class       (m_push_class),
      .m_push_tag         (m_push_tag),
      .m_push_words       (m_push_words),
      .m_push_units       (m_push_units),
      .m_push_mark        (m_push_mark),
      .m_push_errored     (m_push_errored),
      .m_push_complete    (m_push_complete),
      .m_prog_open_valid  (m_prog_open_valid),
      .m_prog_open_tag    (m_prog_open_tag),
      .m_prog_open_words  (m_prog_open_words),
      .m_prog_done_tag    (m_prog_done_tag),
      .m_prog_done_words  (m_prog_done_words),
      .m_rd_valid         (),
      .m_rd_data          (),
      .m_dep_valid        (m_dep_valid),
      .m_dep_class        (m_dep_class),
      .m_tmo_valid        (),
      .m_tmo_tag          (),
      .m_inject_done      (),
      .m_evt_credit_viol  (m_evt_credit_viol),
      .m_evt_desc_corr    (),
      .m_evt_desc_uncorr  (),
      .m_set_clear        (),
      .m_empty            (m_empty)
  );

  // Apply only on a drained row
  // The drain holds the ingress between packets and waits for an empty
  // crosspoint with no departure in flight.
  always @(*) begin
    if (!rst && apply) begin
      assume (m_empty);
      assume (!in_valid && !row_open_reg);
      assume (!in_cmd_valid);
      assume (!m_push_valid);
    end
  end

  // Design state seen by the lemmas
  wire                              stage_valid = u_xpoint.u_push.stage_valid_reg;
  wire                              stage_complete = u_xpoint.u_push.stage_complete_reg;
  wire [               CLASS_W-1:0] stage_class = u_xpoint.u_push.stage_class_reg;
  wire [                 TAG_W-1:0] stage_tag = u_xpoint.u_push.stage_tag_reg;
  wire                              push_valid = u_xpoint.u_push.push_valid_reg;
  wire [          DESC_ENTRY_W-1:0] desc_rd_data = u_xpoint.u_desc_ram.rd_data_reg;

  genvar class_index;
  genvar slot;

  generate
    for (class_index = 0; class_index < CLASSES_USED; class_index = class_index + 1) begin : g_class
      localparam [BASE_W-1:0] BASE = class_index;

      reg  [      COUNT_W-1:0] occupancy_reg;
      reg  [       SLOT_W-1:0] head_reg;
      reg  [       SLOT_W-1:0] write_reg;
      reg  [       SLOT_W-1:0] index_reg;
      reg  [      COUNT_W-1:0] complete_reg;
      reg  [      COUNT_W-1:0] pushed_reg;
      reg  [      WORDS_W-1:0] read_reg;
      reg  [SLOTS*ENTRY_W-1:0] ring_reg;
      reg  [SLOTS*DESC_ENTRY_W-1:0] ring_desc_reg;

      wire                     open_here;
      wire                     idle;
      wire                     write_here;
      wire                     end_here;
      wire                     command_here;
      wire                     read_here;
      wire                     depart_here;
      wire                     push_here;
      wire [      COUNT_W-1:0] freed;
      wire [      ADDR_W-1:0]  wr_addr;
      wire [      ADDR_W-1:0]  rd_addr;

      assign open_here = open_taken && row_class_reg == class_index;
      assign idle = occupancy_reg == {COUNT_W{1'b0}} && !open_here;
      assign write_here = take_word && row_class == class_index;
      assign end_here = write_here && row_last;
      assign command_here = command_valid_reg && command_class_reg == class_index;
      assign read_here = command_here && command_op_reg == `MCQ_OP_READ;
      assign depart_here = command_here && (command_last_reg || command_op_reg == `MCQ_OP_DISCARD);
      assign push_here = m_push_valid && m_push_class == class_index;
      assign freed = command_here ? command_free : {COUNT_W{1'b0}};
      assign wr_addr = u_xpoint.data_wr_addr;
      assign rd_addr = u_xpoint.data_rd_addr;
      assign class_occupancy[class_index*COUNT_W+:COUNT_W] = occupancy_reg;

      wire [SLOT_W-1:0] tail = index_reg + complete_reg[SLOT_W-1:0];

      // Look up a packet by its place behind the head
      function automatic [ENTRY_W-1:0] entry;
        input [COUNT_W-1:0] place;
        reg [SLOT_W-1:0] position;
        begin
          position = index_reg + place[SLOT_W-1:0];
          entry = ring_reg[position*ENTRY_W+:ENTRY_W];
        end
      endfunction

      // Follow writes, frees, pushes and departures
      always @(posedge clk) begin
        if (rst) begin
          occupancy_reg <= {COUNT_W{1'b0}};
          head_reg      <= {SLOT_W{1'b0}};
          write_reg     <= {SLOT_W{1'b0}};
          index_reg     <= {SLOT_W{1'b0}};
          complete_reg  <= {COUNT_W{1'b0}};
          pushed_reg    <= {COUNT_W{1'b0}};
          read_reg      <= {WORDS_W{1'b0}};
        end else begin
          occupancy_reg <= occupancy_reg + {{(COUNT_W - 1) {1'b0}}, write_here} - freed;
          if (write_here && idle) begin
            head_reg  <= wr_addr[SLOT_W-1:0];
            write_reg <= wr_addr[SLOT_W-1:0] + 1'b1;
          end else begin
            head_reg <= head_reg + freed[SLOT_W-1:0];
            if (write_here) begin
              write_reg <= write_reg + 1'b1;
            end
          end
          if (end_here) begin
            ring_reg[tail*ENTRY_W+:ENTRY_W] <= end_entry;
            ring_desc_reg[tail*DESC_ENTRY_W+:DESC_ENTRY_W] <= u_xpoint.desc_wr_data;
          end
          index_reg <= index_reg + {{(SLOT_W - 1) {1'b0}}, depart_here};
          complete_reg <= complete_reg + {{(COUNT_W - 1) {1'b0}}, end_here} -
              {{(COUNT_W - 1) {1'b0}}, depart_here};
          pushed_reg <= pushed_reg + {{(COUNT_W - 1) {1'b0}}, push_here} -
              {{(COUNT_W - 1) {1'b0}}, depart_here};
          if (depart_here) begin
            read_reg <= {WORDS_W{1'b0}};
          end else if (read_here) begin
            read_reg <= read_reg + 1'b1;
          end
        end
      end

      // Head of the class as the scheduler sees it after the applied command
      wire [COUNT_W-1:0] pushed_after;
      wire [WORDS_W-1:0] read_after;
      wire [ENTRY_W-1:0] head_entry;
      wire [WORDS_W-1:0] words_after;
      wire               tracked_head;
      wire               known_complete;
      wire [WORDS_W-1:0] readable;

      assign pushed_after = pushed_reg - {{(COUNT_W - 1) {1'b0}}, depart_here};
      assign read_after = depart_here ? {WORDS_W{1'b0}} :
          read_reg + {{(WORDS_W - 1) {1'b0}}, read_here};
      assign head_entry = entry({{(COUNT_W - 1) {1'b0}}, depart_here});
      assign words_after = words_of(head_entry[UNITS_W-1:0]);
      assign tracked_head = track_open_reg && !close_now && track_class_reg == class_index &&
          pushed_after == 4'd1;
      assign known_complete = pushed_after != {COUNT_W{1'b0}} && !tracked_head;
      assign readable = !tracked_head ? words_after : open_hit ? m_prog_open_words :
          track_written_reg;

      assign can_read[class_index] = pushed_after != {COUNT_W{1'b0}} && read_after < readable;
      assign can_discard[class_index] = known_complete && read_after == {WORDS_W{1'b0}};
      assign head_first[class_index] = read_after == {WORDS_W{1'b0}};
      assign head_last[class_index] = known_complete && read_after + 1'b1 == words_after;
      assign head_words[class_index*WORDS_W+:WORDS_W] = words_after;

      // Packet sums of the class
      reg [SUM_W-1:0] held_words;
      reg             entries_legal;

      always @(*) begin
        held_words = !open_here ? {SUM_W{1'b0}} : complete_reg != 4'd0 ? SUM_W'(row_count_reg) :
            SUM_W'(row_count_reg) - SUM_W'(read_reg);
        entries_legal = 1'b1;
        for (integer place = 0; place < SLOTS; place = place + 1) begin
          if (place < complete_reg) begin
            held_words = held_words + SUM_W'(words_of(entry(place)[UNITS_W-1:0])) -
                (place == 0 ? SUM_W'(read_reg) : {SUM_W{1'b0}});
            entries_legal = entries_legal && entry(place)[UNITS_W-1:0] != {UNITS_W{1'b0}} &&
                entry(place)[UNITS_W-1:0] <= {REGION_WORDS[UNITS_W-4:0], 3'd0};
          end
        end
      end

      // Places of the staged and registered pushes
      wire               push_reg_here;
      wire               stage_here;
      wire [COUNT_W-1:0] in_flight;
      wire [COUNT_W-1:0] granted;
      wire [COUNT_W-1:0] stage_place;
      wire [ENTRY_W-1:0] push_entry;
      wire [ENTRY_W-1:0] stage_entry;
      wire [ENTRY_W-1:0] track_entry;

      assign push_reg_here = push_valid && u_xpoint.u_push.push_class_reg == class_index;
      assign stage_here = stage_valid && stage_class == class_index;
      assign in_flight = {{(COUNT_W - 1) {1'b0}}, push_reg_here} +
          {{(COUNT_W - 1) {1'b0}}, stage_here};
      assign granted = pushed_reg + in_flight;
      assign stage_place = pushed_reg + {{(COUNT_W - 1) {1'b0}}, push_reg_here};
      assign push_entry = entry(pushed_reg);
      assign stage_entry = entry(stage_place);
      assign track_entry = entry(pushed_reg - 1'b1);

      // Descriptor of every packet in the ring, as written
      // The ring keeps the written entry beside its fields, and one lemma per
      // slot ties the two, so the descriptor RAM lemma only moves data.
      wire [SLOTS*DESC_ENTRY_W-1:0] expected_desc;
      wire [DESC_ENTRY_W-1:0] stage_desc;

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        localparam [SLOT_W-1:0] SLOT = slot;

        wire [ENTRY_W-1:0] slot_entry;
        wire [`MCQ_LANE_CODE_W-1:0] code;
        wire [SLOT_W-1:0] age = SLOT - index_reg;

        assign slot_entry = ring_reg[slot*ENTRY_W+:ENTRY_W];

        mcq_secded_enc u_enc (
            .data({{(`MCQ_LANE_W - ENTRY_W) {1'b0}}, slot_entry}),
            .code(code)
        );

        assign expected_desc[slot*DESC_ENTRY_W+:DESC_ENTRY_W] = {
          code[`MCQ_DESC_DATA_W+:TAG_W], code[`MCQ_LANE_W+:`MCQ_CHECK_W], code[`MCQ_DESC_DATA_W-1:0]
        };

        always @(*) begin
          if (!rst && {1'b0, age} < complete_reg) begin
            l_ring_desc : assert (ring_desc_reg[slot*DESC_ENTRY_W+:DESC_ENTRY_W] ==
                expected_desc[slot*DESC_ENTRY_W+:DESC_ENTRY_W]);
          end
        end
      end

      wire [SLOT_W-1:0] stage_position = index_reg + stage_place[SLOT_W-1:0];

      assign stage_desc = ring_desc_reg[stage_position*DESC_ENTRY_W+:DESC_ENTRY_W];

      // Design state of the class
      wire [ADDR_W-1:0] wr_ptr = u_xpoint.g_class[class_index].u_class.wr_ptr_reg;
      wire [ADDR_W-1:0] rd_ptr = u_xpoint.g_class[class_index].u_class.rd_ptr_reg;
      wire [ADDR_W-1:0] desc_wr_ptr = u_xpoint.g_class[class_index].u_class.desc_wr_ptr_reg;
      wire [ADDR_W-1:0] push_ptr = u_xpoint.g_class[class_index].u_class.push_ptr_reg;
      wire [USED_W-1:0] used = u_xpoint.g_class[class_index].u_class.used_reg;
      wire [USED_W-1:0] unpushed = u_xpoint.g_class[class_index].u_class.unpushed_reg;
      wire [CREDIT_W-1:0] credit = u_xpoint.g_class[class_index].u_class.credit_reg;
      wire [USED_W-1:0] region_end = u_xpoint.g_class[class_index].u_class.region_end_reg;
      wire [CREDIT_W-1:0] age_count = u_xpoint.g_class[class_index].u_age.count_reg;

      // Properties
      always @(*) begin
        if (!rst) begin
          // Occupancy equals the words written minus the words freed
          a_occupancy : assert (used == {{(USED_W - COUNT_W) {1'b0}}, occupancy_reg});

          // Never free more words than the class holds
          if (command_here) begin
            a_no_double_free : assert (command_free <= occupancy_reg);
          end

          // Every departure has a complete packet not yet departed
          if (depart_here) begin
            a_departure_once : assert (complete_reg != {COUNT_W{1'b0}});
          end

          // A read names the oldest word written in an earlier cycle and not freed
          if (read_here) begin
            a_read_written : assert (occupancy_reg != {COUNT_W{1'b0}});
            a_read_order : assert (rd_addr == {BASE, head_reg});
          end

          // Words are written in order inside the region
          if (write_here) begin
            a_write_region : assert (wr_addr[ADDR_W-1:SLOT_W] == BASE);
            if (!idle) begin
              a_write_order : assert (wr_addr[SLOT_W-1:0] == write_reg);
            end
          end

          // Pushes follow the write order of the class
          if (push_here) begin
            if (pushed_reg < complete_reg) begin
              a_push_tag : assert (m_push_tag == push_entry[ENTRY_TAG+:TAG_W]);
            end else begin
              a_push_open : assert (!m_push_complete && open_here && pushed_reg == complete_reg);
              a_push_open_tag : assert (m_push_tag == open_tag);
            end
            if (m_push_complete) begin
              a_push_units : assert (m_push_units == push_entry[UNITS_W-1:0]);
              a_push_words : assert (m_push_words == words_of(push_entry[UNITS_W-1:0]));
              a_push_mark : assert (m_push_mark == (push_entry[ENTRY_MARK] || push_entry[ENTRY_ERROR]));
              a_push_errored : assert (m_push_errored == (push_entry[ENTRY_ERROR] && !push_entry[ENTRY_MARK]));
            end
          end

          // A close from the progress export names the complete tracked packet
          if (close_now && track_class_reg == class_index) begin
            a_close_complete : assert (pushed_reg != 4'd0 && pushed_reg <= complete_reg);
            a_close_words : assert (m_prog_done_words == words_of(track_entry[UNITS_W-1:0]));
          end
          if (push_incomplete && m_push_class == class_index && push_done_hit) begin
            a_push_done : assert (pushed_reg < complete_reg &&
                m_prog_done_words == words_of(push_entry[UNITS_W-1:0]));
          end
        end
      end

      // Lemmas
      always @(*) begin
        if (!rst) begin
          l_counts : assert (complete_reg <= REGION_WORDS && occupancy_reg <= REGION_WORDS &&
              pushed_reg <= complete_reg + {3'd0, open_here});
          if (open_here) begin
            l_open_fits : assert ({1'b0, occupancy_reg} + {1'b0, row_words_reg} -
                {1'b0, row_count_reg} <= {1'b0, REGION_WORDS});
          end
          l_held : assert (held_words == SUM_W'(occupancy_reg));
          l_entries : assert (entries_legal);
          l_read_none : assert (pushed_reg != 4'd0 || read_reg == {WORDS_W{1'b0}});
          if (complete_reg != 4'd0) begin
            l_read_head : assert (read_reg < words_of(entry(0)[UNITS_W-1:0]));
          end else if (open_here) begin
            l_read_open_head : assert (read_reg <= row_count_reg);
          end else begin
            l_read_idle : assert (read_reg == {WORDS_W{1'b0}});
          end

          // Pointers
          l_ring : assert (head_reg + occupancy_reg[SLOT_W-1:0] == write_reg);
          if (idle) begin
            l_idle_pointers : assert (wr_ptr == rd_ptr && wr_ptr[ADDR_W-1:SLOT_W] == BASE);
          end else begin
            l_rd_ptr : assert (rd_ptr == {BASE, head_reg});
            l_wr_ptr : assert (wr_ptr == {BASE, write_reg});
          end
          l_desc_region : assert (desc_wr_ptr[ADDR_W-1:SLOT_W] == BASE &&
              push_ptr[ADDR_W-1:SLOT_W] == BASE);
          l_desc_count : assert (desc_wr_ptr[SLOT_W-1:0] - push_ptr[SLOT_W-1:0] ==
              unpushed[SLOT_W-1:0]);
          l_region_end : assert (region_end == {1'b0, BASE, {SLOT_W{1'b0}}} + USED_W'(REGION_WORDS));

          // Push accounting
          if (open_here && u_xpoint.open_pushed_reg) begin
            l_open_granted : assert (unpushed == '0 && granted == complete_reg + 4'd1);
          end else begin
            l_granted : assert (granted <= complete_reg &&
                unpushed == {{(USED_W - COUNT_W) {1'b0}}, complete_reg - granted});
          end
          l_credit : assert ({1'b0, credit} == 5'd8 - {1'b0, granted});
          l_age_count : assert (age_count == pushed_reg);
          if (!(track_open_reg && track_class_reg == class_index)) begin
            l_pushed_complete : assert (pushed_reg <= complete_reg);
          end else if (pushed_reg > complete_reg) begin
            l_track_open : assert (open_here && pushed_reg == complete_reg + 4'd1 &&
                track_tag_reg == open_tag && track_written_reg <= row_count_reg);
          end else begin
            l_track_closed : assert (pushed_reg != 4'd0 &&
                track_tag_reg == track_entry[ENTRY_TAG+:TAG_W] &&
                track_written_reg < words_of(track_entry[UNITS_W-1:0]));
            l_track_younger : assert (history_reg[tag_reg-track_tag_reg-4'd1] == class_index &&
                tag_reg - track_tag_reg != 4'd0 &&
                tag_reg - track_tag_reg <= 4'd3 && !push_reg_here && (!stage_here || close_now) &&
                complete_reg - pushed_reg <= tag_reg - track_tag_reg - 4'd1 - {3'd0, open_taken});
            l_track_recent : assert (
                (track_tag_reg == done_tag && done_words_reg == words_of(track_entry[UNITS_W-1:0])) ||
                (track_tag_reg == export_done_tag_reg[0+:TAG_W] &&
                 export_done_words_reg[0+:WORDS_W] == words_of(track_entry[UNITS_W-1:0])) ||
                (track_tag_reg == export_done_tag_reg[TAG_W+:TAG_W] &&
                 export_done_words_reg[WORDS_W+:WORDS_W] == words_of(track_entry[UNITS_W-1:0])));
          end

          // Staged push and its descriptor read
          if (stage_here) begin
            if (stage_complete) begin
              l_stage_complete : assert (stage_place < complete_reg);
              l_stage_desc : assert (desc_rd_data == stage_desc);
            end else if (stage_place < complete_reg) begin
              l_stage_closed : assert (stage_tag == stage_entry[ENTRY_TAG+:TAG_W] &&
                  stage_tag == done_tag && !open_taken && stage_place + 4'd1 == complete_reg &&
                  history_reg[0] == class_index &&
                  done_words_reg == words_of(stage_entry[UNITS_W-1:0]));
            end else begin
              l_stage_open : assert (open_here && stage_place == complete_reg &&
                  stage_tag == open_tag);
            end
          end

          // Registered push of a packet that closed on its way
          if (push_reg_here && !m_push_complete) begin
            l_push_open_alone : assert (!stage_here);
          end
          if (push_reg_here && !m_push_complete && pushed_reg < complete_reg) begin
            l_push_closed_younger : assert (history_reg[tag_reg-m_push_tag-4'd1] == class_index &&
                tag_reg - m_push_tag != 4'd0 && tag_reg - m_push_tag <= 4'd2 &&
                complete_reg - pushed_reg <= tag_reg - m_push_tag - {3'd0, open_taken});
            l_push_closed : assert (
                (m_push_tag == done_tag && done_words_reg == words_of(push_entry[UNITS_W-1:0])) ||
                (m_push_tag == export_done_tag_reg[0+:TAG_W] &&
                 export_done_words_reg[0+:WORDS_W] == words_of(push_entry[UNITS_W-1:0])));
          end

          // Applied command
          if (command_here) begin
            l_command_pushed : assert (pushed_reg != 4'd0);
            if (track_open_reg && track_class_reg == class_index && pushed_reg == 4'd1) begin
              l_command_tracked : assert (!depart_here && read_reg < track_written_reg);
            end
            if (command_op_reg == `MCQ_OP_DISCARD) begin
              l_discard : assert (complete_reg != 4'd0 && read_reg == '0 &&
                  command_words_reg == words_of(entry(0)[UNITS_W-1:0]));
            end else if (complete_reg != 4'd0) begin
              l_read_complete : assert (read_reg + {3'd0, !command_last_reg} <
                  words_of(entry(0)[UNITS_W-1:0]));
            end else begin
              l_read_behind : assert (open_here && read_reg < row_count_reg);
            end
            if (command_op_reg == `MCQ_OP_READ && command_last_reg) begin
              l_read_last : assert (complete_reg != 4'd0 &&
                  read_reg + 1'b1 == words_of(entry(0)[UNITS_W-1:0]));
            end
          end
        end
      end

      // Descriptor RAM holds every unpushed descriptor
      // Each row is checked at its fixed address, so that only the ring is
      // looked up by position.
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_desc
        localparam [SLOT_W-1:0] ROW = slot;

        wire [SLOT_W-1:0] offset = ROW - push_ptr[SLOT_W-1:0];
        wire [SLOT_W-1:0] position = index_reg + granted[SLOT_W-1:0] + offset;
        reg  [DESC_ENTRY_W-1:0] expected;

        always @(*) begin
          expected = {DESC_ENTRY_W{1'b0}};
          for (integer place = 0; place < SLOTS; place = place + 1) begin
            if (position == place) begin
              expected = ring_desc_reg[place*DESC_ENTRY_W+:DESC_ENTRY_W];
            end
          end
        end

        always @(*) begin
          if (!rst && {{(USED_W - SLOT_W) {1'b0}}, offset} < unpushed &&
              !(open_here && u_xpoint.open_pushed_reg)) begin
            l_desc_entry : assert (u_xpoint.u_desc_ram.mem[{BASE, ROW}] == expected);
          end
        end
      end
    end
  endgenerate

  // Lemmas of the shared state
  always @(*) begin
    if (!rst) begin
      // A write lands exactly on the words the harness accepted
      a_write_taken : assert (u_xpoint.word_write == take_word);
      a_violation : assert (m_evt_credit_viol == viol_expect_reg);

      // Departures follow the ending commands
      a_departure : assert (m_dep_valid == (command_valid_reg &&
          (command_last_reg || command_op_reg == `MCQ_OP_DISCARD)));
      if (m_dep_valid) begin
        a_departure_class : assert (m_dep_class == {1'b0, command_class_reg});
      end

      // The progress export shows the open and the last complete packet
      a_export_open : assert (m_prog_open_valid == export_open_valid_reg[1]);
      if (m_prog_open_valid) begin
        a_export_open_fields : assert (m_prog_open_tag == export_open_tag_reg[TAG_W+:TAG_W] &&
            m_prog_open_words == export_open_words_reg[WORDS_W+:WORDS_W]);
      end
      a_export_done : assert (m_prog_done_tag == export_done_tag_reg[TAG_W+:TAG_W] &&
          m_prog_done_words == export_done_words_reg[WORDS_W+:WORDS_W]);

      // No read and write of one data address in one cycle
      if (u_xpoint.word_write && u_xpoint.read_apply) begin
        a_data_collision : assert (u_xpoint.data_wr_addr != u_xpoint.data_rd_addr);
      end
    end
  end

  always @(*) begin
    l_reset_count : assert (reset_count_reg != 2'd3);
    if (!rst) begin
      l_tag : assert (u_xpoint.tag_reg == tag_reg);
      l_done_tag : assert (u_xpoint.done_tag_reg == done_tag);
      l_done_words : assert (u_xpoint.done_words_reg == done_words_reg);
      l_open_valid : assert (u_xpoint.open_valid_reg == open_taken);
      l_open_pushed : assert (!u_xpoint.open_pushed_reg || open_taken);
      if (row_open_reg) begin
        l_row_count : assert (row_count_reg != '0 && row_count_reg < row_words_reg &&
            row_words_reg == words_of(row_units_reg) && row_units_reg != '0 &&
            row_units_reg <= MAX_UNITS && row_class_reg < CLASSES_USED);
      end
      if (open_taken) begin
        l_open_record : assert (row_sel_reg && history_reg[0] == row_class_reg[0] && row_words_reg <= REGION_WORDS && u_xpoint.open_class_reg == row_class_reg &&
            u_xpoint.open_words_reg == row_count_reg &&
            u_xpoint.open_declared_reg == row_words_reg &&
            u_xpoint.open_units_reg == row_units_reg &&
            u_xpoint.open_mark_reg == row_mark_reg && u_xpoint.open_tag_reg == open_tag);
      end
      l_command : assert (u_xpoint.cmd_valid_reg == command_valid_reg);
      if (command_valid_reg) begin
        l_command_fields : assert (u_xpoint.cmd_op_reg == command_op_reg &&
            u_xpoint.cmd_class_reg == {1'b0, command_class_reg} &&
            (command_op_reg == `MCQ_OP_READ || u_xpoint.cmd_words_reg == command_words_reg));
      end
      l_stopped : assert (!u_xpoint.u_push.stopped_reg);

      // Export stages
      l_export_open_stage : assert (u_xpoint.prog_open_valid_reg[0] == export_open_valid_reg[0]);
      if (export_open_valid_reg[0]) begin
        l_export_open_stage_fields : assert (
            u_xpoint.prog_open_tag_reg[0+:TAG_W] == export_open_tag_reg[0+:TAG_W] &&
            u_xpoint.prog_open_words_reg[0+:WORDS_W] == export_open_words_reg[0+:WORDS_W]);
      end
      l_export_done_stage : assert (
          u_xpoint.prog_done_tag_reg[0+:TAG_W] == export_done_tag_reg[0+:TAG_W] &&
          u_xpoint.prog_done_words_reg[0+:WORDS_W] == export_done_words_reg[0+:WORDS_W]);
      if (open_taken) begin
        l_export_done_open : assert (export_done_tag_reg[0+:TAG_W] == done_tag &&
            (row_count_reg == 4'd1 || export_done_tag_reg[TAG_W+:TAG_W] == done_tag));
      end
      l_export_done_recent : assert (export_done_tag_reg[0+:TAG_W] == done_tag ?
          export_done_words_reg[0+:WORDS_W] == done_words_reg :
          export_done_tag_reg[0+:TAG_W] == done_tag - 1'b1);
      l_export_done_older : assert (
          export_done_tag_reg[TAG_W+:TAG_W] == export_done_tag_reg[0+:TAG_W] ?
          export_done_words_reg[WORDS_W+:WORDS_W] == export_done_words_reg[0+:WORDS_W] :
          export_done_tag_reg[TAG_W+:TAG_W] == export_done_tag_reg[0+:TAG_W] - 1'b1);

      if (stage_valid) begin
        l_stage_class : assert (stage_class < CLASSES_USED);
      end
      if (push_valid) begin
        l_push_class : assert (u_xpoint.u_push.push_class_reg < CLASSES_USED);
      end
      if (track_open_reg) begin
        l_track_class : assert (track_class_reg < CLASSES_USED);
      end

      // An open push in flight comes after the close of the tracked packet
      if (push_valid && !u_xpoint.u_push.push_complete_reg) begin
        l_push_untracked : assert (!track_open_reg);
      end
      l_open_pushes : assert (!(stage_valid && !stage_complete && push_valid &&
          !u_xpoint.u_push.push_complete_reg));
      if (stage_valid && !stage_complete && track_open_reg) begin
        l_stage_untracked : assert (close_now);
      end
      l_idle_classes : assert (u_xpoint.g_class[2].u_class.used_reg == '0 &&
          u_xpoint.g_class[3].u_class.used_reg == '0 &&
          u_xpoint.g_class[2].u_class.unpushed_reg == '0 &&
          u_xpoint.g_class[3].u_class.unpushed_reg == '0 &&
          u_xpoint.g_class[2].u_class.credit_reg != '0 &&
          u_xpoint.g_class[3].u_class.credit_reg != '0 &&
          u_xpoint.g_class[2].u_age.count_reg == '0 &&
          u_xpoint.g_class[3].u_age.count_reg == '0);
    end
  end

  // Every exported open record names a packet with at least that many words
  genvar stage;

  generate
    for (stage = 0; stage < 2; stage = stage + 1) begin : g_export
      wire [  TAG_W-1:0] stage_tag = export_open_tag_reg[stage*TAG_W+:TAG_W];
      wire [WORDS_W-1:0] stage_words = export_open_words_reg[stage*WORDS_W+:WORDS_W];

      always @(*) begin
        if (!rst && export_open_valid_reg[stage]) begin
          l_export_open_written : assert (
              (open_taken && stage_tag == open_tag && stage_words <= row_count_reg) ||
              ((stage == 1 || !open_taken) && stage_tag == done_tag &&
               stage_words < done_words_reg) ||
              (stage == 1 && stage_tag == export_done_tag_reg[0+:TAG_W] &&
               stage_words < export_done_words_reg[0+:WORDS_W]));
        end
      end
    end
  endgenerate

`ifdef MCQ_FORMAL_COVER
  // Reachability of the cases the proof is about
  reg seen_read_reg;
  reg seen_discard_reg;
  reg seen_departure_reg;

  always @(posedge clk) begin
    if (rst) begin
      seen_read_reg      <= 1'b0;
      seen_discard_reg   <= 1'b0;
      seen_departure_reg <= 1'b0;
    end else begin
      seen_read_reg <= seen_read_reg || (command_valid_reg && command_op_reg == `MCQ_OP_READ);
      seen_discard_reg <= seen_discard_reg ||
          (command_valid_reg && command_op_reg == `MCQ_OP_DISCARD);
      seen_departure_reg <= seen_departure_reg || m_dep_valid;
    end
  end

  always @(*) begin
    if (!rst) begin
      c_wrap_held : cover (g_class[0].write_here && !g_class[0].idle &&
          u_xpoint.data_wr_addr[SLOT_W-1:0] == {SLOT_W{1'b0}} &&
          g_class[0].occupancy_reg != 4'd0);
      c_read_and_discard : cover (seen_read_reg && seen_discard_reg);
      c_queue_full : cover (g_class[1].complete_reg == REGION_WORDS);
      c_window_full : cover ({1'b0, g_class[0].credit} == 5'd8 - {1'b0, REGION_WORDS});
      c_cut_through_read : cover (g_class[1].read_here && g_class[1].complete_reg == 4'd0);
      c_truncated : cover (take_end && row_error && count_now != row_words);
      c_violation : cover (m_evt_credit_viol);
      c_apply : cover (apply && seen_departure_reg);
    end
  end
`endif

endmodule
