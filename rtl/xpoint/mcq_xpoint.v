// Crosspoint buffer

`include "mcq_defs.vh"

module mcq_xpoint (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   s_row_valid,
    input  wire                                   s_row_sel,
    input  wire                                   s_row_first,
    input  wire                                   s_row_last,
    input  wire [                `MCQ_CODE_W-1:0] s_row_data,
    input  wire [               `MCQ_CLASS_W-1:0] s_row_class,
    input  wire [               `MCQ_WORDS_W-1:0] s_row_words,
    input  wire [               `MCQ_UNITS_W-1:0] s_row_units,
    input  wire                                   s_row_mark,
    input  wire                                   s_row_error,
    input  wire [                `MCQ_TIME_W-1:0] s_row_stamp,
    input  wire                                   s_row_stamped,
    input  wire                                   s_row_beat_first,
    input  wire                                   s_row_beat_last,
    input  wire [                            1:0] s_row_beats,
    input  wire [                `MCQ_MODE_W-1:0] cfg_mode,
    input  wire [`MCQ_CLASSES*`MCQ_XP_ADDR_W-1:0] cfg_base,
    input  wire [`MCQ_CLASSES*`MCQ_XP_USED_W-1:0] cfg_size,
    input  wire                                   cfg_ct_enable,
    input  wire [        `MCQ_COL_MODE_THR_W-1:0] cfg_ct_threshold,
    input  wire                                   cfg_row_gang,
    input  wire [                            1:0] cfg_row_lane,
    input  wire                                   cfg_col_gang,
    input  wire [                            1:0] cfg_col_lane,
    input  wire                                   s_apply,
    input  wire                                   s_drain_discard,
    input  wire                                   s_hol_tick,
    input  wire                                   s_age_tick,
    input  wire [             `MCQ_TIMEOUT_W-1:0] cfg_hol_timeout,
    input  wire                                   cfg_mark_enable,
    input  wire [           `MCQ_MARK_THRS_W-1:0] cfg_mark_threshold,
    input  wire                                   s_inject_arm,
    input  wire [                            1:0] s_inject_target,
    input  wire [                            1:0] s_inject_lane,
    input  wire                                   s_inject_double,
    input  wire                                   s_inject_generation,
    input  wire                                   s_cmd_valid,
    input  wire                                   s_cmd_op,
    input  wire [               `MCQ_CLASS_W-1:0] s_cmd_class,
    input  wire                                   s_cmd_first,
    input  wire                                   s_cmd_last,
    input  wire [               `MCQ_WORDS_W-1:0] s_cmd_words,
    input  wire                                   s_cmd_free,
    input  wire                                   s_set_clear,
    output wire                                   m_push_valid,
    output wire [               `MCQ_CLASS_W-1:0] m_push_class,
    output wire [                 `MCQ_TAG_W-1:0] m_push_tag,
    output wire [               `MCQ_WORDS_W-1:0] m_push_words,
    output wire [               `MCQ_UNITS_W-1:0] m_push_units,
    output wire                                   m_push_mark,
    output wire                                   m_push_errored,
    output wire                                   m_push_complete,
    output wire                                   m_prog_open_valid,
    output wire [                 `MCQ_TAG_W-1:0] m_prog_open_tag,
    output wire [               `MCQ_WORDS_W-1:0] m_prog_open_words,
    output wire [                 `MCQ_TAG_W-1:0] m_prog_done_tag,
    output wire [               `MCQ_WORDS_W-1:0] m_prog_done_words,
    output wire                                   m_rd_valid,
    output wire [                 `MCQ_RAM_W-1:0] m_rd_data,
    output wire                                   m_dep_valid,
    output wire [               `MCQ_CLASS_W-1:0] m_dep_class,
    output wire [               `MCQ_CLASSES-1:0] m_tmo_valid,
    output wire [    `MCQ_CLASSES*`MCQ_TAG_W-1:0] m_tmo_tag,
    output wire                                   m_inject_done,
    output wire                                   m_evt_credit_viol,
    output wire                                   m_evt_desc_corr,
    output wire                                   m_evt_desc_uncorr,
    output wire                                   m_set_clear,
    output wire                                   m_empty
);

  localparam CLASSES = `MCQ_CLASSES;
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam ADDR_W = `MCQ_XP_ADDR_W;
  localparam USED_W = `MCQ_XP_USED_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam UNITS_W = `MCQ_UNITS_W;
  localparam TAG_W = `MCQ_TAG_W;
  localparam CREDIT_W = `MCQ_WIN_CREDIT_W;
  localparam UNIT_SHIFT = UNITS_W - WORDS_W;
  localparam DESC_DATA_W = `MCQ_DESC_DATA_W + TAG_W;
  localparam DESC_ENTRY_W = `MCQ_DESC_W + TAG_W;
  localparam PROG_STAGES = 2;
  localparam BEATS_W = 2;
  localparam [WORDS_W-1:0] BEAT_ROUND = 3;

  // Gang role
  wire                           slice_mode;
  wire                           leader;
  wire                           packet_export;
  wire                           port_to_gang;

  // Row write
  wire                           row_first;
  wire                           row_last;
  wire [            WORDS_W-1:0] row_words;
  wire                           row_take;
  wire                           first_take;
  wire                           next_take;
  wire [             USED_W-1:0] free_here;
  wire                           violation;
  wire                           accept;
  wire                           word_write;
  wire                           packet_end;
  wire [            CLASS_W-1:0] write_class;
  wire [            WORDS_W-1:0] words_total;
  wire [            WORDS_W-1:0] declared_words;
  wire [            UNITS_W-1:0] declared_units;
  wire [            UNITS_W-1:0] final_units;
  wire [            WORDS_W-1:0] cut_beat_words;
  wire [            WORDS_W-1:0] packet_words;
  wire                           packet_mark;
  wire [              TAG_W-1:0] packet_tag;
  wire                           packet_pushed;
  wire                           desc_write;
  wire [  `MCQ_SIDE_STAMP_W-1:0] side_stamp;
  wire                           side_error;
  wire                           side_stamped;
  reg  [        `MCQ_SIDE_W-1:0] side;
  wire [         `MCQ_RAM_W-1:0] data_wr_data;
  wire [             ADDR_W-1:0] data_wr_addr;

  // Open packet record
  reg                            open_valid_reg;
  reg  [            CLASS_W-1:0] open_class_reg;
  reg  [              TAG_W-1:0] open_tag_reg;
  reg  [            WORDS_W-1:0] open_words_reg;
  reg  [            WORDS_W-1:0] open_declared_reg;
  reg  [            UNITS_W-1:0] open_units_reg;
  reg                            open_mark_reg;
  reg                            open_pushed_reg;
  reg  [              TAG_W-1:0] tag_reg;
  reg  [              TAG_W-1:0] done_tag_reg;
  reg  [            WORDS_W-1:0] done_words_reg;
  reg                            viol_reg;

  // Progress export
  wire [            WORDS_W-1:0] open_packet_words;
  wire [            WORDS_W-1:0] open_written_words;
  wire [            WORDS_W-1:0] open_export_words;
  wire [            WORDS_W-1:0] push_declared_words;
  reg  [        PROG_STAGES-1:0] prog_open_valid_reg;
  reg  [  PROG_STAGES*TAG_W-1:0] prog_open_tag_reg;
  reg  [PROG_STAGES*WORDS_W-1:0] prog_open_words_reg;
  reg  [  PROG_STAGES*TAG_W-1:0] prog_done_tag_reg;
  reg  [PROG_STAGES*WORDS_W-1:0] prog_done_words_reg;

  // Descriptor write
  wire [        `MCQ_LANE_W-1:0] desc_enc_data;
  wire [   `MCQ_LANE_CODE_W-1:0] desc_enc_code;
  wire [       DESC_ENTRY_W-1:0] desc_wr_data;
  wire [             ADDR_W-1:0] desc_wr_addr;

  // Commands
  reg                            cmd_valid_reg;
  reg                            cmd_op_reg;
  reg                            cmd_first_reg;
  reg  [            CLASS_W-1:0] cmd_class_reg;
  reg  [            WORDS_W-1:0] cmd_words_reg;
  reg                            dep_valid_reg;
  reg                            rd_valid_reg;
  reg  [            WORDS_W-1:0] slice_free_reg;
  reg  [    CLASSES*BEATS_W-1:0] head_reads_reg;
  reg  [    CLASSES*BEATS_W-1:0] head_reads_next;
  wire [            WORDS_W-1:0] cmd_slice_words;
  wire [            BEATS_W-1:0] cmd_head_reads;
  wire                           read_apply;
  wire                           discard_apply;
  wire                           free_apply;
  wire [            WORDS_W-1:0] free_words;
  wire [             ADDR_W-1:0] data_rd_addr;
  wire [         `MCQ_RAM_W-1:0] data_rd_data;

  // Class state
  wire [            CLASSES-1:0] class_in_use;
  wire [     CLASSES*USED_W-1:0] class_size;
  wire [     CLASSES*ADDR_W-1:0] class_wr_addr;
  wire [     CLASSES*ADDR_W-1:0] class_rd_addr;
  wire [     CLASSES*ADDR_W-1:0] class_desc_wr_addr;
  wire [     CLASSES*ADDR_W-1:0] class_push_addr;
  wire [     CLASSES*USED_W-1:0] class_used;
  wire [     CLASSES*USED_W-1:0] class_free;
  wire [            CLASSES-1:0] class_unpushed;
  wire [   CLASSES*CREDIT_W-1:0] class_credit;
  wire [            CLASSES-1:0] class_credit_ok;
  wire [            CLASSES-1:0] class_open;
  wire [            CLASSES-1:0] class_free_here;
  wire [            CLASSES-1:0] class_end_here;
  wire [            CLASSES-1:0] class_request_here;

  // Push
  wire [            CLASSES-1:0] push_take;
  wire [            CLASSES-1:0] push_complete;
  wire                           push_open;
  wire                           desc_rd_en;
  wire [             ADDR_W-1:0] desc_rd_addr;
  wire [       DESC_ENTRY_W-1:0] desc_rd_data;

  // Residence age guard
  wire [            CLASSES-1:0] class_aged;
  wire                           first_read;
  wire                           read_aged;
  reg                            rd_aged_reg;
  reg  [         `MCQ_RAM_W-1:0] rd_data;

  // Congestion mark
  wire                           rd_marked;

  // Re-base and clear
  wire                           class_clear;
  wire                           stopped;
  wire                           stop_clear;
  wire                           clear_quiet;
  wire                           stop_ready;
  wire                           set_clear;
  reg                            set_clear_reg;

  // Head age
  wire [            CLASSES-1:0] class_head_complete;
  wire [            CLASSES-1:0] class_request;
  wire [      CLASSES*TAG_W-1:0] class_head_tag;
  wire [            CLASSES-1:0] class_pushed_none;

  // Error injection
  wire                           inject_ready;
  wire                           inject_data;
  wire                           inject_desc;
  reg  [         `MCQ_RAM_W-1:0] data_flip;
  wire [       DESC_ENTRY_W-1:0] desc_flip;
  wire                           inject_rearm;
  reg                            inject_generation_reg;
  reg                            inject_spent_reg;
  reg                            inject_done_reg;

  genvar class_index;

  // Take the role in a gang
  // A leader holds word 0 of every packet of its set. Members keep their
  // slices in step with it but never push, export or request.
  assign slice_mode = cfg_row_gang || cfg_col_gang;
  assign leader = (!cfg_row_gang || cfg_row_lane == 2'd0) && (!cfg_col_gang || cfg_col_lane == 2'd0);
  assign packet_export = cfg_row_gang && !cfg_col_gang;
  assign port_to_gang = cfg_col_gang && !cfg_row_gang;

  // Re-base every class on a row apply
  // The row is drained and held when the apply comes, so no word, command or
  // push meets it.
  assign class_clear = s_apply || stop_clear;

  // Clear a stopped crosspoint in a discard drain
  // Once every pushed packet has left, the packets still held can no longer
  // be sent. They are dropped without departures, because the adapter takes
  // its new base from the counts after the drain.
  assign clear_quiet = !open_valid_reg && !row_take && !cmd_valid_reg && !dep_valid_reg;
  assign stop_ready = stopped && s_drain_discard && &class_pushed_none && clear_quiet;

  // Clear a set one cycle after its leader is ready
  // The members hold the same unpushed slices as a stopped leader, and they
  // learn of the stop only through the leader's registered clear. Every
  // crosspoint of the set then clears in the same cycle, while still quiet.
  assign set_clear = leader ? set_clear_reg : s_set_clear;
  assign stop_clear = slice_mode ? set_clear && s_drain_discard && clear_quiet : stop_ready;

  always @(posedge clk) begin
    if (rst) begin
      set_clear_reg <= 1'b0;
    end else begin
      set_clear_reg <= slice_mode && stop_ready && !stop_clear;
    end
  end

  // Classes in use by mode
  // A class past the row's class count gets a size of zero, so any packet
  // sent to it is refused as a credit violation.
  assign class_in_use[0] = 1'b1;
  assign class_in_use[1] = cfg_mode != `MCQ_MODE_ONE;
  assign class_in_use[2] = cfg_mode == `MCQ_MODE_FOUR;
  assign class_in_use[3] = cfg_mode == `MCQ_MODE_FOUR;

  // Frame slices by beats
  // A slice starts on its beat 0 word. A gang row ends it on the last beat.
  // A port row sending to a gang ends every slice on the packet's last word
  // instead, because the other columns may still take words of the last
  // beat after this one, and only that word carries the packet's error.
  assign row_first = slice_mode ? s_row_beat_first : s_row_first;
  assign row_last = slice_mode && cfg_row_gang ? s_row_beat_last : s_row_last;
  assign row_words = slice_mode ? {{(WORDS_W - BEATS_W) {1'b0}}, s_row_beats} : s_row_words;

  // Check the first word against free space
  assign row_take = s_row_valid && s_row_sel;
  assign first_take = row_take && row_first;
  assign next_take = row_take && !row_first && open_valid_reg;
  assign free_here = class_free[s_row_class*USED_W+:USED_W];
  assign violation = first_take && {{(USED_W - WORDS_W) {1'b0}}, row_words} > free_here;
  assign accept = first_take && !violation;
  assign word_write = accept || next_take;
  assign packet_end = port_to_gang ? s_row_valid && s_row_last && (accept || open_valid_reg) :
      word_write && row_last;

  // Take packet fields from the row on a first word, else from the record
  assign write_class = first_take ? s_row_class : open_class_reg;
  assign words_total = first_take ? {{(WORDS_W - 1) {1'b0}}, 1'b1} :
      open_words_reg + {{(WORDS_W - 1) {1'b0}}, next_take};
  assign declared_words = first_take ? row_words : open_declared_reg;
  assign declared_units = first_take ? s_row_units : open_units_reg;
  assign packet_mark = first_take ? s_row_mark : open_mark_reg;
  assign packet_tag = first_take ? tag_reg : open_tag_reg;
  assign packet_pushed = !first_take && (open_pushed_reg || push_open);

  // Shorten the length of a packet closed early
  // A gang row fills every slice to its beats, so it keeps the declared
  // length. A port row closed early in a gang column has filled only the
  // beats it reached, so the set is sized and freed by those beats.
  assign cut_beat_words = words_total << 2;
  assign final_units = (slice_mode && !port_to_gang) || words_total == declared_words ?
      declared_units : port_to_gang ? {cut_beat_words, {UNIT_SHIFT{1'b0}}} :
      {words_total, {UNIT_SHIFT{1'b0}}};

  // Count a packet's words from its length
  assign packet_words = declared_units[UNITS_W-1:UNIT_SHIFT] +
      {{(WORDS_W - 1) {1'b0}}, |declared_units[UNIT_SHIFT-1:0]};

  // Build the data RAM word
  // The stamp and the stamped flag ride on the first word only. The aged
  // bit is never stored, and it lies outside the parity.
  assign side_stamp = first_take ? s_row_stamp : {`MCQ_SIDE_STAMP_W{1'b0}};
  assign side_stamped = first_take && s_row_stamped;
  assign side_error = row_last && s_row_error;

  always @(*) begin
    side = {`MCQ_SIDE_W{1'b0}};
    side[`MCQ_SIDE_STAMP_LSB+:`MCQ_SIDE_STAMP_W] = side_stamp;
    side[`MCQ_SIDE_ERROR] = side_error;
    side[`MCQ_SIDE_STAMPED] = side_stamped;
    side[`MCQ_SIDE_PARITY] = ^{side_stamped, side_error, side_stamp};
  end

  assign data_wr_data = {side, s_row_data} ^ (inject_data ? data_flip : {`MCQ_RAM_W{1'b0}});
  assign data_wr_addr = class_wr_addr[write_class*ADDR_W+:ADDR_W];

  // Encode the descriptor
  // The tag is stored above the descriptor fields and is covered by the same
  // check bits, so an entry is MCQ_DESC_W plus MCQ_TAG_W bits wide.
  assign desc_write = packet_end && !packet_pushed;
  assign desc_enc_data = {
    {(`MCQ_LANE_W - DESC_DATA_W) {1'b0}}, packet_tag, packet_mark, side_error, final_units
  };

  mcq_secded_enc u_desc_enc (
      .data(desc_enc_data),
      .code(desc_enc_code)
  );

  assign desc_wr_data = {
    desc_enc_code[`MCQ_DESC_DATA_W+:TAG_W],
    desc_enc_code[`MCQ_LANE_W+:`MCQ_CHECK_W],
    desc_enc_code[`MCQ_DESC_DATA_W-1:0]
  } ^ (inject_desc ? desc_flip : {DESC_ENTRY_W{1'b0}});

  // The padding bits of the shortened code are constant zero
  wire [`MCQ_LANE_W-DESC_DATA_W-1:0] unused_enc_pad;

  assign unused_enc_pad = desc_enc_code[`MCQ_LANE_W-1:DESC_DATA_W];
  assign desc_wr_addr   = class_desc_wr_addr[write_class*ADDR_W+:ADDR_W];

  // Track the open packet
  always @(posedge clk) begin
    if (rst) begin
      open_valid_reg    <= 1'b0;
      open_class_reg    <= {CLASS_W{1'b0}};
      open_tag_reg      <= {TAG_W{1'b0}};
      open_words_reg    <= {WORDS_W{1'b0}};
      open_declared_reg <= {WORDS_W{1'b0}};
      open_units_reg    <= {UNITS_W{1'b0}};
      open_mark_reg     <= 1'b0;
      open_pushed_reg   <= 1'b0;
    end else begin
      open_valid_reg <= (open_valid_reg || accept) && !packet_end;
      if (word_write) begin
        open_words_reg <= words_total;
      end
      if (accept) begin
        open_class_reg    <= s_row_class;
        open_tag_reg      <= tag_reg;
        open_declared_reg <= row_words;
        open_units_reg    <= s_row_units;
        open_mark_reg     <= s_row_mark;
      end
      if (accept || packet_end) begin
        open_pushed_reg <= 1'b0;
      end else if (push_open) begin
        open_pushed_reg <= 1'b1;
      end
    end
  end

  // Count tags and record the last completed packet
  // The done tag resets to all ones so that it never names the first
  // packet, which takes tag zero.
  always @(posedge clk) begin
    if (rst) begin
      tag_reg        <= {TAG_W{1'b0}};
      done_tag_reg   <= {TAG_W{1'b1}};
      done_words_reg <= {WORDS_W{1'b0}};
      viol_reg       <= 1'b0;
    end else begin
      if (accept) begin
        tag_reg <= tag_reg + 1'b1;
      end
      if (packet_end) begin
        done_tag_reg   <= packet_tag;
        done_words_reg <= packet_export ? packet_words : words_total;
      end
      viol_reg <= violation && leader;
    end
  end

  // Count the reads of each class's head slice
  // A slice is freed whole by its free command, and only the words not yet
  // read are left to free then, pads included.
  integer head_class;

  always @(*) begin
    head_reads_next = head_reads_reg;
    for (head_class = 0; head_class < CLASSES; head_class = head_class + 1) begin
      if (cmd_class_reg == head_class[CLASS_W-1:0]) begin
        if (dep_valid_reg) begin
          head_reads_next[head_class*BEATS_W+:BEATS_W] = {BEATS_W{1'b0}};
        end else if (read_apply && slice_mode) begin
          head_reads_next[head_class*BEATS_W+:BEATS_W] =
              head_reads_reg[head_class*BEATS_W+:BEATS_W] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst || class_clear) begin
      head_reads_reg <= {(CLASSES * BEATS_W) {1'b0}};
    end else begin
      head_reads_reg <= head_reads_next;
    end
  end

  // Size a freed slice from the command
  // A port column names the packet's words and a gang column its beats.
  assign cmd_slice_words = cfg_col_gang ? s_cmd_words : (s_cmd_words + BEAT_ROUND) >> 2;
  assign cmd_head_reads  = head_reads_next[s_cmd_class*BEATS_W+:BEATS_W];

  // Register the command
  always @(posedge clk) begin
    if (rst) begin
      cmd_valid_reg  <= 1'b0;
      cmd_op_reg     <= `MCQ_OP_READ;
      cmd_first_reg  <= 1'b0;
      cmd_class_reg  <= {CLASS_W{1'b0}};
      cmd_words_reg  <= {WORDS_W{1'b0}};
      dep_valid_reg  <= 1'b0;
      rd_valid_reg   <= 1'b0;
      slice_free_reg <= {WORDS_W{1'b0}};
    end else begin
      cmd_valid_reg  <= s_cmd_valid;
      cmd_op_reg     <= s_cmd_op;
      cmd_first_reg  <= s_cmd_first;
      cmd_class_reg  <= s_cmd_class;
      cmd_words_reg  <= s_cmd_words;
      dep_valid_reg  <= s_cmd_free;
      rd_valid_reg   <= read_apply;
      slice_free_reg <= cmd_slice_words - {{(WORDS_W - BEATS_W) {1'b0}}, cmd_head_reads};
    end
  end

  // Apply the command
  // Words are freed in the cycle the RAM is read, so the write side can reuse
  // a word one cycle after its read and never meets the read on one address.
  // In slice mode a discard reads nothing, and the free does the freeing.
  assign read_apply = cmd_valid_reg && cmd_op_reg == `MCQ_OP_READ;
  assign discard_apply = cmd_valid_reg && cmd_op_reg == `MCQ_OP_DISCARD;
  assign free_apply = read_apply || (slice_mode ? dep_valid_reg : discard_apply);
  assign free_words = slice_mode && dep_valid_reg ? slice_free_reg :
      !slice_mode && discard_apply ? cmd_words_reg : {{(WORDS_W - 1) {1'b0}}, 1'b1};
  assign data_rd_addr = class_rd_addr[cmd_class_reg*ADDR_W+:ADDR_W];

  // Keep per-class state
  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
      assign class_size[class_index*USED_W+:USED_W] = class_in_use[class_index] ?
          cfg_size[class_index*USED_W+:USED_W] : {USED_W{1'b0}};
      assign class_open[class_index] = open_valid_reg && open_class_reg == class_index;
      assign class_credit_ok[class_index] = class_credit[class_index*CREDIT_W+:CREDIT_W] !=
          {CREDIT_W{1'b0}};

      // Free, end and request only the leader's packets
      // A member takes no window credit, and its free retires the oldest
      // descriptor in place of a push, so its counts stay bounded.
      assign class_free_here[class_index] = dep_valid_reg && cmd_class_reg == class_index;
      assign class_end_here[class_index] = class_free_here[class_index] && leader;
      assign class_request_here[class_index] = class_request[class_index] && leader;

      mcq_xpoint_class u_class (
          .clk          (clk),
          .rst          (rst),
          .cfg_base     (cfg_base[class_index*ADDR_W+:ADDR_W]),
          .cfg_size     (class_size[class_index*USED_W+:USED_W]),
          .clear        (class_clear),
          .word_write   (word_write && write_class == class_index),
          .desc_write   (desc_write && write_class == class_index),
          .open_here    (class_open[class_index]),
          .push_take    (push_take[class_index]),
          .push_complete(leader ? push_complete[class_index] : class_free_here[class_index]),
          .free_apply   (free_apply && cmd_class_reg == class_index),
          .free_words   (free_words),
          .end_apply    (class_end_here[class_index]),
          .wr_addr      (class_wr_addr[class_index*ADDR_W+:ADDR_W]),
          .rd_addr      (class_rd_addr[class_index*ADDR_W+:ADDR_W]),
          .desc_wr_addr (class_desc_wr_addr[class_index*ADDR_W+:ADDR_W]),
          .push_addr    (class_push_addr[class_index*ADDR_W+:ADDR_W]),
          .used         (class_used[class_index*USED_W+:USED_W]),
          .free         (class_free[class_index*USED_W+:USED_W]),
          .unpushed     (class_unpushed[class_index]),
          .credit       (class_credit[class_index*CREDIT_W+:CREDIT_W])
      );

      // A complete packet is held when the class holds more words than its
      // open packet. An open packet already being read is the head and holds
      // no more than its own words.
      assign class_head_complete[class_index] = class_open[class_index] ?
          class_used[class_index*USED_W+:USED_W] > {{(USED_W - WORDS_W) {1'b0}}, open_words_reg} :
          class_used[class_index*USED_W+:USED_W] != {USED_W{1'b0}};

      mcq_xpoint_age u_age (
          .clk            (clk),
          .rst            (rst),
          .clear          (class_clear),
          .s_hol_tick     (s_hol_tick),
          .cfg_hol_timeout(cfg_hol_timeout),
          .head_complete  (class_head_complete[class_index]),
          .push_here      (m_push_valid && m_push_class == class_index),
          .push_tag       (m_push_tag),
          .command_here   (cmd_valid_reg && cmd_class_reg == class_index),
          .end_here       (class_end_here[class_index]),
          .request        (class_request[class_index]),
          .head_tag       (class_head_tag[class_index*TAG_W+:TAG_W]),
          .pushed_none    (class_pushed_none[class_index])
      );

      mcq_xpoint_guard u_guard (
          .clk       (clk),
          .rst       (rst),
          .clear     (class_clear),
          .s_age_tick(s_age_tick),
          .take      (accept && s_row_class == class_index),
          .leave     (class_free_here[class_index]),
          .aged      (class_aged[class_index])
      );
    end
  endgenerate

  // Show progress in packet words where a port column reads an input gang
  // Every lane has written as many words as the leader, so the packet's
  // first four words per leader word are in place.
  assign open_packet_words = open_units_reg[UNITS_W-1:UNIT_SHIFT] +
      {{(WORDS_W - 1) {1'b0}}, |open_units_reg[UNIT_SHIFT-1:0]};
  assign open_written_words = open_words_reg << 2;
  assign open_export_words = !packet_export ? open_words_reg :
      open_written_words < open_packet_words ? open_written_words : open_packet_words;
  assign push_declared_words = packet_export ? open_packet_words : open_declared_reg;

  // Push descriptors
  mcq_xpoint_push u_push (
      .clk                (clk),
      .rst                (rst),
      .clear              (class_clear),
      .cfg_ct_enable      (cfg_ct_enable),
      .cfg_ct_threshold   (cfg_ct_threshold),
      .cfg_leader         (leader),
      .cfg_store_forward  (port_to_gang),
      .cfg_beats          (cfg_col_gang),
      .class_credit_ok    (class_credit_ok),
      .class_unpushed     (class_unpushed),
      .class_push_addr    (class_push_addr),
      .open_valid         (open_valid_reg),
      .open_class         (open_class_reg),
      .open_tag           (open_tag_reg),
      .open_words         (open_export_words),
      .open_declared_words(push_declared_words),
      .open_units         (open_units_reg),
      .open_mark          (open_mark_reg),
      .open_pushed        (open_pushed_reg),
      .desc_rd_data       (desc_rd_data),
      .push_take          (push_take),
      .push_complete      (push_complete),
      .push_open          (push_open),
      .desc_rd_en         (desc_rd_en),
      .desc_rd_addr       (desc_rd_addr),
      .m_push_valid       (m_push_valid),
      .m_push_class       (m_push_class),
      .m_push_tag         (m_push_tag),
      .m_push_words       (m_push_words),
      .m_push_units       (m_push_units),
      .m_push_mark        (m_push_mark),
      .m_push_errored     (m_push_errored),
      .m_push_complete    (m_push_complete),
      .m_evt_desc_corr    (m_evt_desc_corr),
      .m_evt_desc_uncorr  (m_evt_desc_uncorr),
      .stopped            (stopped)
  );

  // Corrupt the next write while armed
  // One write is corrupted per arm, so the arm may stay high for a few
  // cycles after the done pulse. A new generation with the arm still high
  // is a fresh arming write and allows one more corruption.
  assign inject_rearm = s_inject_generation != inject_generation_reg;
  assign inject_ready = s_inject_arm && (!inject_spent_reg || inject_rearm);
  assign inject_data = inject_ready && word_write &&
      (s_inject_target == `MCQ_INJECT_DATA || s_inject_target == `MCQ_INJECT_SIDE);
  assign inject_desc = inject_ready && desc_write && s_inject_target == `MCQ_INJECT_DESC;
  assign desc_flip = {{(DESC_ENTRY_W - 2) {1'b0}}, s_inject_double, 1'b1};

  always @(*) begin
    data_flip = {`MCQ_RAM_W{1'b0}};
    if (s_inject_target == `MCQ_INJECT_SIDE) begin
      data_flip[`MCQ_CODE_W+`MCQ_SIDE_STAMP_LSB] = 1'b1;
    end else begin
      data_flip[s_inject_lane*`MCQ_LANE_CODE_W]   = 1'b1;
      data_flip[s_inject_lane*`MCQ_LANE_CODE_W+1] = s_inject_double;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      inject_generation_reg <= 1'b0;
      inject_spent_reg      <= 1'b0;
      inject_done_reg       <= 1'b0;
    end else begin
      inject_generation_reg <= s_inject_generation;
      inject_spent_reg      <= s_inject_arm &&
          ((inject_spent_reg && !inject_rearm) || inject_data || inject_desc);
      inject_done_reg <= inject_data || inject_desc;
    end
  end

  // Data RAM
  mcq_ram_1r1w #(
      .WIDTH (`MCQ_RAM_W),
      .DEPTH (`MCQ_XP_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (word_write),
      .wr_addr(data_wr_addr),
      .wr_data(data_wr_data),
      .rd_en  (read_apply),
      .rd_addr(data_rd_addr),
      .rd_data(data_rd_data)
  );

  // Descriptor RAM
  mcq_ram_1r1w #(
      .WIDTH (DESC_ENTRY_W),
      .DEPTH (`MCQ_XP_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_desc_ram (
      .clk    (clk),
      .wr_en  (desc_write),
      .wr_addr(desc_wr_addr),
      .wr_data(desc_wr_data),
      .rd_en  (desc_rd_en),
      .rd_addr(desc_rd_addr),
      .rd_data(desc_rd_data)
  );

  // The last flag of a command is not needed because the class state keeps
  // its own packet framing and the free flag ends a packet.
  wire unused_cmd_last;

  assign unused_cmd_last = s_cmd_last;

  // Mark the first word of an aged packet on the read data
  // Only the leader holds word 0 of a packet. The flag is registered in step
  // with the RAM read, so the aged bit leaves from a flop and adds no logic
  // to the read path.
  assign first_read = read_apply && cmd_first_reg && leader;
  assign read_aged = first_read && class_aged[cmd_class_reg];

  always @(posedge clk) begin
    if (rst) begin
      rd_aged_reg <= 1'b0;
    end else begin
      rd_aged_reg <= read_aged;
    end
  end

  // Decide the congestion mark of a first word on the leader
  // The settings and the count are those of the cycle in which the command
  // arrives, as for the residence, and the result is registered in step
  // with the RAM read.
  mcq_xpoint_mark u_mark (
      .clk          (clk),
      .rst          (rst),
      .cfg_enable   (cfg_mark_enable),
      .cfg_threshold(cfg_mark_threshold),
      .class_size   (class_size),
      .class_used   (class_used),
      .write_valid  (word_write),
      .write_class  (write_class),
      .cmd_class    (cmd_class_reg),
      .decide       (first_read),
      .marked       (rd_marked)
  );

  // Replace the stored aged and congested bits, which are written as zero
  wire [1:0] unused_stored_flags;

  assign unused_stored_flags = {
    data_rd_data[`MCQ_CODE_W+`MCQ_SIDE_CONGESTED], data_rd_data[`MCQ_CODE_W+`MCQ_SIDE_AGED]
  };

  always @(*) begin
    rd_data = {`MCQ_RAM_W{rd_valid_reg}} & data_rd_data;
    rd_data[`MCQ_CODE_W+`MCQ_SIDE_AGED] = rd_aged_reg;
    rd_data[`MCQ_CODE_W+`MCQ_SIDE_CONGESTED] = rd_marked;
  end

  // Delay the progress export to match the push
  // A packet pushed before completion reaches the scheduler two cycles after
  // it was picked. The export is delayed by the same two cycles, so the
  // scheduler sees every progress change of that packet after its push and
  // never misses a completion that a following short packet overwrites.
  always @(posedge clk) begin
    if (rst) begin
      prog_open_valid_reg <= {PROG_STAGES{1'b0}};
      prog_open_tag_reg   <= {(PROG_STAGES * TAG_W) {1'b0}};
      prog_open_words_reg <= {(PROG_STAGES * WORDS_W) {1'b0}};
      prog_done_tag_reg   <= {(PROG_STAGES * TAG_W) {1'b1}};
      prog_done_words_reg <= {(PROG_STAGES * WORDS_W) {1'b0}};
    end else begin
      prog_open_valid_reg <= {prog_open_valid_reg[PROG_STAGES-2:0], open_valid_reg && leader};
      prog_open_tag_reg <= {prog_open_tag_reg[(PROG_STAGES-1)*TAG_W-1:0], open_tag_reg};
      prog_open_words_reg <= {
        prog_open_words_reg[(PROG_STAGES-1)*WORDS_W-1:0],
        leader ? open_export_words : {WORDS_W{1'b0}}
      };
      prog_done_tag_reg <= {prog_done_tag_reg[(PROG_STAGES-1)*TAG_W-1:0], done_tag_reg};
      prog_done_words_reg <= {
        prog_done_words_reg[(PROG_STAGES-1)*WORDS_W-1:0], leader ? done_words_reg : {WORDS_W{1'b0}}
      };
    end
  end

  // Outputs
  assign m_prog_open_valid = prog_open_valid_reg[PROG_STAGES-1];
  assign m_prog_open_tag = prog_open_tag_reg[(PROG_STAGES-1)*TAG_W+:TAG_W];
  assign m_prog_open_words = prog_open_words_reg[(PROG_STAGES-1)*WORDS_W+:WORDS_W];
  assign m_prog_done_tag = prog_done_tag_reg[(PROG_STAGES-1)*TAG_W+:TAG_W];
  assign m_prog_done_words = prog_done_words_reg[(PROG_STAGES-1)*WORDS_W+:WORDS_W];
  assign m_rd_valid = rd_valid_reg;
  assign m_rd_data = rd_data;
  assign m_dep_valid = dep_valid_reg;
  assign m_dep_class = cmd_class_reg;
  assign m_evt_credit_viol = viol_reg;
  assign m_empty = class_used == {(CLASSES * USED_W) {1'b0}} && !open_valid_reg && !rd_valid_reg &&
      head_reads_reg == {(CLASSES * BEATS_W) {1'b0}};
  assign m_tmo_valid = class_request_here;
  assign m_tmo_tag = class_head_tag;
  assign m_inject_done = inject_done_reg;
  assign m_set_clear = set_clear_reg;

endmodule
