// Gang set proof harness

`include "mcq_defs.vh"

module mcq_formal_gang (
    input wire                                   clk,
    input wire                                   in_valid,
    input wire                                   in_sel,
    input wire [               `MCQ_CLASS_W-1:0] in_class,
    input wire [               `MCQ_UNITS_W-1:0] in_units,
    input wire                                   in_mark,
    input wire                                   in_error,
    input wire                                   in_ct_enable,
    input wire [        `MCQ_COL_MODE_THR_W-1:0] in_ct_threshold,
    input wire [`MCQ_CLASSES*`MCQ_QUANTUM_W-1:0] in_quanta,
    input wire                                   in_out_enable,
    input wire                                   in_hol_tick,
    input wire [                            1:0] in_hol_timeout,
    input wire [                            3:0] in_tready
);

  localparam N = `MCQ_NUM_PORTS;
  localparam LANES = 4;
  localparam ROW_W = $clog2(N);
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam UNITS_W = `MCQ_UNITS_W;
  localparam USED_W = `MCQ_XP_USED_W;
  localparam ADDR_W = `MCQ_XP_ADDR_W;
  localparam DESC_ENTRY_W = `MCQ_DESC_W + `MCQ_TAG_W;

  // Two classes of REGION_WORDS words each, packets of 1 to MAX_WORDS words
  localparam CLASSES_USED = 2;
  localparam [USED_W-1:0] REGION_WORDS = `MCQ_FORMAL_REGION_WORDS;
  localparam [WORDS_W-1:0] MAX_WORDS = `MCQ_FORMAL_MAX_WORDS;
  localparam [UNITS_W-1:0] MAX_UNITS = MAX_WORDS * 8;
  localparam SIZE_SLOTS = 4;
  localparam SEQ_W = 5;

  // Reset for the first two cycles
  reg  [1:0] reset_count_reg = 2'd0;
  wire       rst;

  always @(posedge clk) begin
    if (reset_count_reg != 2'd2) begin
      reset_count_reg <= reset_count_reg + 2'd1;
    end
  end

  assign rst = reset_count_reg != 2'd2;

  // Hold the settings from reset on
  reg                                   ct_enable_reg;
  reg [        `MCQ_COL_MODE_THR_W-1:0] ct_threshold_reg;
  reg [`MCQ_CLASSES*`MCQ_QUANTUM_W-1:0] quanta_reg;
  reg [                            1:0] hol_timeout_reg;

  always @(posedge clk) begin
    if (rst) begin
      ct_enable_reg    <= in_ct_enable;
      ct_threshold_reg <= in_ct_threshold;
      quanta_reg       <= in_quanta;
      hol_timeout_reg  <= in_hol_timeout;
    end
  end

  always @(*) begin
    if (rst) begin
      assume (in_ct_threshold != {`MCQ_COL_MODE_THR_W{1'b0}});
      assume (in_ct_threshold <= MAX_WORDS);
    end
  end

  // Input gang driver
  // The four lanes of the gang move one beat per cycle in lock step, and
  // every lane carries exactly S words of a packet, as the ingress delivers
  // them after filling short lanes.
  reg                open_reg;
  reg  [WORDS_W-1:0] beat_reg;
  reg  [CLASS_W-1:0] class_reg;
  reg  [WORDS_W-1:0] words_reg;
  reg  [UNITS_W-1:0] units_reg;
  reg                mark_reg;
  reg                sel_reg;
  reg  [  SEQ_W-1:0] seq_reg;

  wire               beat_valid;
  wire [WORDS_W-1:0] header_words;
  wire [WORDS_W-1:0] packet_words;
  wire [WORDS_W-1:0] packet_beats;
  wire [CLASS_W-1:0] packet_class;
  wire [UNITS_W-1:0] packet_units;
  wire               packet_mark;
  wire               packet_sel;
  wire               beat_first;
  wire               beat_last;
  wire               packet_error;
  wire               start;

  assign beat_valid = in_valid && !rst;
  assign header_words = WORDS_W'((in_units + 7'd7) >> 3);
  assign packet_words = open_reg ? words_reg : header_words;
  assign packet_beats = (packet_words + 4'd3) >> 2;
  assign packet_class = open_reg ? class_reg : in_class;
  assign packet_units = open_reg ? units_reg : in_units;
  assign packet_mark = open_reg ? mark_reg : in_mark;
  assign packet_sel = open_reg ? sel_reg : in_sel;
  assign beat_first = !open_reg;
  assign beat_last = (open_reg ? beat_reg : {WORDS_W{1'b0}}) + 1'b1 == packet_beats;
  assign packet_error = beat_last && in_error;
  assign start = beat_valid && !open_reg && packet_sel;

  always @(posedge clk) begin
    if (rst) begin
      open_reg <= 1'b0;
      beat_reg <= {WORDS_W{1'b0}};
      seq_reg  <= {SEQ_W{1'b0}};
    end else if (beat_valid) begin
      open_reg <= !beat_last;
      beat_reg <= open_reg ? beat_reg + 1'b1 : {{(WORDS_W - 1) {1'b0}}, 1'b1};
      if (beat_last && packet_sel) begin
        seq_reg <= seq_reg + 1'b1;
      end
    end
    if (beat_valid && !open_reg) begin
      class_reg <= in_class;
      words_reg <= header_words;
      units_reg <= in_units;
      mark_reg  <= in_mark;
      sel_reg   <= in_sel;
    end
  end

  // Header and gap rules of the row bus
  always @(*) begin
    if (!rst && beat_valid && !open_reg) begin
      assume (in_units != {UNITS_W{1'b0}});
      assume (in_units <= MAX_UNITS);
      assume (in_class < CLASSES_USED);
`ifdef MCQ_FORMAL_GANG_OUTPUT
      // Send class 0 only, because packets keep their order per class and
      // the egress check numbers them across the gang
      assume (in_sel);
      assume (!in_mark);
      assume (in_class == {CLASS_W{1'b0}});
`endif
    end
`ifdef MCQ_FORMAL_GANG_OUTPUT
    // Keep every packet whole, because a complete errored packet is dropped
    if (!rst && beat_valid) begin
      assume (!in_error);
    end
`endif
    if (!rst && open_reg) begin
      assume (in_valid);
    end
  end

  // Lane words carry the packet number
  // Bit 5 is set in every word and bits 4 to 0 hold the packet number, so a
  // pad, which leaves with zero data, is told apart from a word.
  wire [     `MCQ_LANE_W-1:0] lane_data;
  wire [`MCQ_LANE_CODE_W-1:0] lane_code;

`ifdef MCQ_FORMAL_GANG_OUTPUT
  assign lane_data = {{(`MCQ_LANE_W - SEQ_W - 1) {1'b0}}, 1'b1, seq_reg};
`else
  assign lane_data = {`MCQ_LANE_W{1'b0}};
`endif

  mcq_secded_enc u_enc (
      .data(lane_data),
      .code(lane_code)
  );

  // Row buses of the four lanes
  wire [N-1:0] row_valid = {N{beat_valid}};
  wire [N-1:0] row_first = {N{beat_first}};
  wire [N-1:0] row_last = {N{beat_last}};
  wire [N*CLASS_W-1:0] row_class = {N{packet_class}};
  wire [N*WORDS_W-1:0] row_words = {N{packet_words}};
  wire [N*WORDS_W-1:0] row_beats = {N{packet_beats}};
  wire [N*UNITS_W-1:0] row_units = {N{packet_units}};
  wire [N-1:0] row_mark = {N{packet_mark}};
  wire [N-1:0] row_error = {N{packet_error}};
  wire [N*`MCQ_CODE_W-1:0] row_data = {N{{(`MCQ_CODE_W - `MCQ_LANE_CODE_W) {1'b0}}, lane_code}};

  // Adapter credit per class
  // The adapter charges every crosspoint of the set with the slice of S words
  // and gets them back with the set's departure, oldest first.
  wire [CLASSES_USED-1:0] depart_class;
  wire [CLASSES_USED*USED_W-1:0] charged;

  genvar class_index;
  genvar lane;

  generate
    for (
        class_index = 0; class_index < CLASSES_USED; class_index = class_index + 1
    ) begin : g_credit
      reg  [            USED_W-1:0] charged_reg;
      reg  [SIZE_SLOTS*WORDS_W-1:0] sizes_reg;
      reg  [                   1:0] head_reg;
      reg  [                   1:0] tail_reg;
      wire                          charge;
      wire [           WORDS_W-1:0] returned;

      assign charge = start && in_class == class_index;
      assign returned = depart_class[class_index] ? sizes_reg[head_reg*WORDS_W+:WORDS_W] :
          {WORDS_W{1'b0}};
      assign charged[class_index*USED_W+:USED_W] = charged_reg;

      always @(posedge clk) begin
        if (rst) begin
          charged_reg <= {USED_W{1'b0}};
          head_reg    <= 2'd0;
          tail_reg    <= 2'd0;
        end else begin
          charged_reg <= charged_reg + (charge ? {{(USED_W - WORDS_W) {1'b0}}, packet_beats} :
              {USED_W{1'b0}}) - {{(USED_W - WORDS_W) {1'b0}}, returned};
          if (charge) begin
            tail_reg <= tail_reg + 1'b1;
          end
          if (depart_class[class_index]) begin
            head_reg <= head_reg + 1'b1;
          end
        end
        if (charge) begin
          sizes_reg[tail_reg*WORDS_W+:WORDS_W] <= packet_beats;
        end
      end

      // Send only into free space
      always @(*) begin
        if (!rst && charge) begin
          assume ({{(USED_W - WORDS_W) {1'b0}}, packet_beats} <= REGION_WORDS - charged_reg);
        end
      end
    end
  endgenerate

  // Settings of the four rows, the leader's regions in every lane
  wire [N*`MCQ_MODE_W-1:0] row_mode = {N{`MCQ_MODE_TWO}};
  wire [N*`MCQ_CLASSES*ADDR_W-1:0] row_base = {N{7'd0, 7'd0, ADDR_W'(REGION_WORDS), 7'd0}};
  wire [N*`MCQ_CLASSES*USED_W-1:0] row_size = {N{8'd0, 8'd0, REGION_WORDS, REGION_WORDS}};

  // Columns under proof
  // A port column takes the input gang's words in rows 0 to 3, so the set of
  // a packet is the column's four crosspoints. In the output gang lane j of
  // the input gang writes only column j, so the set is the diagonal (j, j)
  // and the other crosspoints stay empty.
`ifdef MCQ_FORMAL_GANG_OUTPUT
  localparam COLUMNS = LANES;
  localparam COL_GANG = 1;
`else
  localparam COLUMNS = 1;
  localparam COL_GANG = 0;
`endif

  wire [COLUMNS*`MCQ_WORD_W-1:0] m_axis_tdata;
  wire [            COLUMNS-1:0] m_axis_tvalid;
  wire [            COLUMNS-1:0] m_axis_tready;
  wire [            COLUMNS-1:0] m_axis_tlast;
  wire [          COLUMNS*N-1:0] dep_valid;
  wire [  COLUMNS*N*CLASS_W-1:0] dep_class;
  wire [          COLUMNS*N-1:0] set_clear;
  wire [            COLUMNS-1:0] poison;
  wire [          COLUMNS*2-1:0] credit_return;
  wire                           out_enable;
  wire                           hol_tick;

  // Leader's command and read metadata
  wire [                  N-1:0] gang_cmd_sel;
  wire [                  N-1:0] gang_cmd_free_sel;
  wire                           gang_cmd_op;
  wire [            CLASS_W-1:0] gang_cmd_class;
  wire                           gang_cmd_first;
  wire                           gang_cmd_last;
  wire [            WORDS_W-1:0] gang_cmd_words;
  wire [                    3:0] gang_cmd_lane_pad;
  wire                           gang_cmd_row_gang;
  wire                           gang_meta_valid;
  wire                           gang_meta_drop;
  wire                           gang_meta_filler;
  wire [              ROW_W-1:0] gang_meta_row;

`ifdef MCQ_FORMAL_GANG_OUTPUT
  // Send every packet, so that each one must leave
  assign m_axis_tready = in_tready;
  assign out_enable    = 1'b1;
  assign hol_tick      = 1'b0;
`else
  assign m_axis_tready = in_tready[0];
  assign out_enable    = in_out_enable;
  assign hol_tick      = in_hol_tick;
`endif

  genvar column;

  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_lane
      localparam LEADER = column == 0;
      localparam [1:0] LANE_INDEX = column;

      wire [      N-1:0] row_sel;
      wire [        2:0] other_poison;
      wire [        5:0] lane_credit;
      wire [      N-1:0] cmd_sel;
      wire [      N-1:0] cmd_free_sel;
      wire               cmd_op;
      wire [CLASS_W-1:0] cmd_class;
      wire               cmd_first;
      wire               cmd_last;
      wire [WORDS_W-1:0] cmd_words;
      wire [        3:0] cmd_lane_pad;
      wire               cmd_row_gang;
      wire               meta_valid;
      wire               meta_drop;
      wire               meta_filler;
      wire [  ROW_W-1:0] meta_row;

      // Select the lane's own row in a gang column, every row in a port column
      if (COL_GANG) begin : g_gang
        assign row_sel = {{(N - 1) {1'b0}}, packet_sel} << column;
        assign other_poison = {
          poison[(column+3)%LANES], poison[(column+2)%LANES], poison[(column+1)%LANES]
        };
        assign lane_credit = LEADER ? credit_return[2+:6] : 6'd0;
      end else begin : g_port
        assign row_sel = {N{packet_sel}};
        assign other_poison = 3'd0;
        assign lane_credit = 6'd0;
      end

      // Take the leader's commands
      if (LEADER) begin : g_leader
        assign gang_cmd_sel      = cmd_sel;
        assign gang_cmd_free_sel = cmd_free_sel;
        assign gang_cmd_op       = cmd_op;
        assign gang_cmd_class    = cmd_class;
        assign gang_cmd_first    = cmd_first;
        assign gang_cmd_last     = cmd_last;
        assign gang_cmd_words    = cmd_words;
        assign gang_cmd_lane_pad = cmd_lane_pad;
        assign gang_cmd_row_gang = cmd_row_gang;
        assign gang_meta_valid   = meta_valid;
        assign gang_meta_drop    = meta_drop;
        assign gang_meta_filler  = meta_filler;
        assign gang_meta_row     = meta_row;
      end

      mcq_column u_column (
          .core_clk             (clk),
          .core_rst             (rst),
          .link_clk             (clk),
          .link_rst             (rst),
          .link_core_rst        (rst),
          .s_row_valid          (row_valid),
          .s_row_sel            (row_sel),
          .s_row_first          (row_first),
          .s_row_last           (row_last),
          .s_row_data           (row_data),
          .s_row_class          (row_class),
          .s_row_words          (row_words),
          .s_row_units          (row_units),
          .s_row_mark           (row_mark),
          .s_row_error          (row_error),
          .s_row_stamp          ({(N * `MCQ_TIME_W) {1'b0}}),
          .s_row_stamped        ({N{1'b0}}),
          .s_row_beat_first     (row_first),
          .s_row_beat_last      (row_last),
          .s_row_beats          (row_beats),
          .cfg_col_gang         (COL_GANG[0]),
          .cfg_col_lane         (LANE_INDEX),
          .s_set_clear          (set_clear[0+:N]),
          .m_set_clear          (set_clear[column*N+:N]),
          .cfg_row_mode         (row_mode),
          .cfg_row_base         (row_base),
          .cfg_row_size         (row_size),
          .cfg_ct_enable        (ct_enable_reg),
          .cfg_ct_threshold     (ct_threshold_reg),
          .cfg_quanta           (quanta_reg),
          .cfg_out_enable       (out_enable),
          .cfg_row_gang         ({N{1'b1}}),
          .s_gang_credit_return (lane_credit),
          .cfg_row_apply        ({N{1'b0}}),
          .ctl_row_discard      ({N{1'b0}}),
          .ctl_hol_tick         (hol_tick),
          .cfg_hol_timeout      ({14'd0, hol_timeout_reg}),
          .cfg_stamp_source     (1'b0),
          .cfg_mark_enable      (1'b0),
          .cfg_mark_threshold   ({`MCQ_MARK_THRS_W{1'b0}}),
          .cfg_inject_arm       (1'b0),
          .cfg_inject_row       ({`MCQ_INJECT_INDEX_W{1'b0}}),
          .cfg_inject_target    (2'd0),
          .cfg_inject_lane      (2'd0),
          .cfg_inject_double    (1'b0),
          .cfg_inject_generation(1'b0),
          .m_inject_done        (),
          .m_row_empty          (),
          .m_dep_valid          (dep_valid[column*N+:N]),
          .m_dep_class          (dep_class[column*N*CLASS_W+:N*CLASS_W]),
          .m_evt_credit_viol    (),
          .m_evt_desc_corr      (),
          .m_evt_desc_uncorr    (),
          .m_evt_data_corr      (),
          .m_evt_data_uncorr    (),
          .m_evt_discard        (),
          .m_evt_discard_reason (),
          .m_evt_packet_out     (),
          .m_evt_out_class      (),
          .m_evt_out_bytes      (),
          .m_evt_out_poisoned   (),
          .m_evt_res_valid      (),
          .m_evt_res_time       (),
          .m_evt_congested      (),
          .m_gang_cmd_sel       (cmd_sel),
          .m_gang_cmd_free_sel  (cmd_free_sel),
          .m_gang_cmd_op        (cmd_op),
          .m_gang_cmd_class     (cmd_class),
          .m_gang_cmd_first     (cmd_first),
          .m_gang_cmd_last      (cmd_last),
          .m_gang_cmd_words     (cmd_words),
          .m_gang_cmd_lane_pad  (cmd_lane_pad),
          .m_gang_cmd_row_gang  (cmd_row_gang),
          .m_gang_meta_valid    (meta_valid),
          .m_gang_meta_drop     (meta_drop),
          .m_gang_meta_filler   (meta_filler),
          .m_gang_meta_row      (meta_row),
          .m_gang_credit_return (credit_return[column*2+:2]),
          .m_axis_tdata         (m_axis_tdata[column*`MCQ_WORD_W+:`MCQ_WORD_W]),
          .m_axis_tvalid        (m_axis_tvalid[column]),
          .m_axis_tready        (m_axis_tready[column]),
          .m_axis_tlast         (m_axis_tlast[column]),
          .m_axis_tuser         (),
          .s_gang_cmd_sel       (gang_cmd_sel),
          .s_gang_cmd_free_sel  (gang_cmd_free_sel),
          .s_gang_cmd_op        (gang_cmd_op),
          .s_gang_cmd_class     (gang_cmd_class),
          .s_gang_cmd_first     (gang_cmd_first),
          .s_gang_cmd_last      (gang_cmd_last),
          .s_gang_cmd_words     (gang_cmd_words),
          .s_gang_cmd_lane_pad  (gang_cmd_lane_pad),
          .s_gang_cmd_row_gang  (gang_cmd_row_gang),
          .s_gang_meta_valid    (gang_meta_valid),
          .s_gang_meta_drop     (gang_meta_drop),
          .s_gang_meta_filler   (gang_meta_filler),
          .s_gang_meta_row      (gang_meta_row),
          .m_gang_poison        (poison[column]),
          .s_gang_poison        (other_poison),
          .m_egress_idle        ()
      );
    end
  endgenerate

  // Return the leader crosspoint's departures to the adapter
  generate
    for (
        class_index = 0; class_index < CLASSES_USED; class_index = class_index + 1
    ) begin : g_depart
      assign depart_class[class_index] = dep_valid[0] && dep_class[0+:CLASS_W] == class_index;
    end
  endgenerate

  // Take the state of each crosspoint of the set
  // Lane 0 holds the leader of the set, and lanes 1 to 3 the members.
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_set
      localparam COLUMN_INDEX = COL_GANG ? lane : 0;
      localparam DEP = COLUMN_INDEX * N + lane;

      wire open_valid = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.open_valid_reg;
      wire [        CLASS_W-1:0] open_class = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.open_class_reg;
      wire [     `MCQ_TAG_W-1:0] open_tag = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.open_tag_reg;
      wire [        WORDS_W-1:0] open_words = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.open_words_reg;
      wire [        UNITS_W-1:0] open_units = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.open_units_reg;
      wire open_mark = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.open_mark_reg;
      wire [`MCQ_TAG_W-1:0] tag = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.tag_reg;
      wire [     `MCQ_TAG_W-1:0] done_tag = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.done_tag_reg;
      wire [`MCQ_CLASSES*USED_W-1:0] used = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.class_used;
      wire [ `MCQ_CLASSES*2-1:0] head_reads = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.head_reads_reg;
      wire word_write = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.word_write;
      wire packet_end = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.packet_end;
      wire desc_write = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.desc_write;
      wire [    `MCQ_LANE_W-1:0] desc_data = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.desc_enc_data;
      wire [         USED_W-1:0] unpushed0 = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.g_class[0].u_class.unpushed_reg;
      wire [         USED_W-1:0] unpushed1 = g_lane[COLUMN_INDEX].u_column.g_row[lane].u_xpoint.g_class[1].u_class.unpushed_reg;
      wire depart = dep_valid[DEP];
      wire [CLASS_W-1:0] depart_class = dep_class[DEP*CLASS_W+:CLASS_W];
      wire [USED_W-1:0] held0 = used[0+:USED_W] + USED_W'(head_reads[0+:2]);
      wire [USED_W-1:0] held1 = used[USED_W+:USED_W] + USED_W'(head_reads[2+:2]);
    end

    // Check that the four crosspoints of a set stay copies
    for (lane = 1; lane < LANES; lane = lane + 1) begin : g_copy
      always @(*) begin
        if (!rst) begin
          // Same open packet and tags
          a_set_open :
          assert (g_set[lane].open_valid == g_set[0].open_valid &&
                  g_set[lane].tag == g_set[0].tag &&
                  g_set[lane].done_tag == g_set[0].done_tag &&
                  (!g_set[0].open_valid ||
                   (g_set[lane].open_class == g_set[0].open_class &&
                    g_set[lane].open_tag == g_set[0].open_tag &&
                    g_set[lane].open_words == g_set[0].open_words &&
                    g_set[lane].open_units == g_set[0].open_units &&
                    g_set[lane].open_mark == g_set[0].open_mark)));

          // Same words held, counting the words read from the head slice
          a_set_used :
          assert (g_set[lane].held0 == g_set[0].held0 && g_set[lane].held1 == g_set[0].held1);

          // Same descriptor for every packet
          // A member never pushes, so it queues a descriptor at every packet
          // end. The leader queues one unless it pushed the packet open.
          a_set_descriptor :
          assert (g_set[lane].desc_write == g_set[0].packet_end &&
                  (!g_set[0].packet_end || g_set[lane].desc_data == g_set[0].desc_data));

          // Departures of a set in the same cycle
          a_set_departure :
          assert (g_set[lane].depart == g_set[0].depart &&
                  (!g_set[0].depart || g_set[lane].depart_class == g_set[0].depart_class));
        end
      end

      // Members keep descriptor queues of equal length
      // They write the same entries in the same cycles and retire them with
      // the set's departures, so equal lengths make equal queues. Their
      // pointers can differ, because each returns to the base when its own
      // crosspoint is idle.
      if (lane > 1) begin : g_member_queue
        always @(*) begin
          if (!rst) begin
            a_member_queue :
            assert (g_set[lane].unpushed0 == g_set[1].unpushed0 &&
                    g_set[lane].unpushed1 == g_set[1].unpushed1);
          end
        end
      end
    end
  endgenerate

`ifdef MCQ_FORMAL_GANG_OUTPUT
  // Follow the gang's packets at each lane of the output gang
  // Packet n carries number n mod 32 in every word. Lane j sends S words of
  // each packet in order, the word of beat b is packet word 4b + j, and a
  // word past the packet's end is a pad with zero data. The egress FIFOs
  // hold more packets than the crosspoints, but a trace within the proof's
  // depth sends fewer than 32, so every number names one packet.
  reg [(1<<SEQ_W)*WORDS_W-1:0] packet_words_reg;
  reg [SEQ_W:0] sent_reg;
  wire [LANES-1:0] lane_second_done;
  wire [LANES-1:0] lane_pad_seen;

  always @(posedge clk) begin
    if (rst) begin
      sent_reg <= {(SEQ_W + 1) {1'b0}};
    end else if (start) begin
      sent_reg <= sent_reg + 1'b1;
    end
    if (start) begin
      packet_words_reg[seq_reg*WORDS_W+:WORDS_W] <= header_words;
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_egress
      reg  [    SEQ_W:0] done_reg;
      reg  [WORDS_W-1:0] count_reg;
      reg                pad_seen_reg;
      wire               move;
      wire [WORDS_W-1:0] words;
      wire [WORDS_W-1:0] beats;
      wire [WORDS_W+1:0] word_index;
      wire               pad;
      wire               last;
      wire [    SEQ_W:0] mark;

      assign move = m_axis_tvalid[lane] && m_axis_tready[lane];
      assign words = packet_words_reg[done_reg[SEQ_W-1:0]*WORDS_W+:WORDS_W];
      assign beats = (words + 4'd3) >> 2;
      assign word_index = {count_reg, 2'd0} + lane;
      assign pad = word_index >= words;
      assign last = count_reg + 1'b1 == beats;
      assign mark = m_axis_tdata[lane*`MCQ_WORD_W+:SEQ_W+1];

      always @(posedge clk) begin
        if (rst) begin
          done_reg     <= {(SEQ_W + 1) {1'b0}};
          count_reg    <= {WORDS_W{1'b0}};
          pad_seen_reg <= 1'b0;
        end else if (move) begin
          done_reg     <= done_reg + m_axis_tlast[lane];
          count_reg    <= m_axis_tlast[lane] ? {WORDS_W{1'b0}} : count_reg + 1'b1;
          pad_seen_reg <= pad_seen_reg || pad;
        end
      end

      assign lane_second_done[lane] = done_reg >= 2;
      assign lane_pad_seen[lane] = pad_seen_reg;

      // Every word belongs to the oldest packet not yet sent on the lane
      always @(*) begin
        if (!rst && move) begin
          a_lane_sent_once : assert (done_reg != sent_reg);
          a_lane_order :
          assert (mark == (pad ? {(SEQ_W + 1) {1'b0}} : {1'b1, done_reg[SEQ_W-1:0]}));
          a_lane_framing : assert (m_axis_tlast[lane] == last);
        end
      end
    end
  endgenerate
`endif

`ifdef MCQ_FORMAL_GANG_LEMMAS
  // Lemmas for the induction
  // Only row 0 is written and only its crosspoint leads a set, so the
  // leader's scheduler names row 0 alone.
  localparam [N-1:0] LEADER_ROW = {{(N - 1) {1'b0}}, 1'b1};
`ifdef MCQ_FORMAL_GANG_OUTPUT
  localparam [N-1:0] SET_ROWS = LEADER_ROW;
  localparam [N-1:0] SCHED_SET_ROWS = {N{1'b0}};
  localparam SCHED_LEADER = 1'b1;
`else
  localparam [N-1:0] SET_ROWS = {N{1'b1}};
  localparam [N-1:0] SCHED_SET_ROWS = {N{1'b1}};
  localparam SCHED_LEADER = 1'b0;
`endif

  wire [N-1:0] row_gang_setting = g_lane[0].u_column.u_osched.row_gang_reg;
  wire [N-1:0] set_rows_setting = g_lane[0].u_column.u_osched.set_rows_reg;
  wire [N-1:0] store_forward_setting = g_lane[0].u_column.u_osched.store_forward_reg;
  wire gang_leader_setting = g_lane[0].u_column.u_osched.gang_leader_reg;
  wire gang_member_setting = g_lane[0].u_column.u_osched.gang_member_reg;
  wire sched_idle = !g_lane[0].u_column.u_osched.u_cmd.cur_valid_reg &&
      g_lane[0].u_column.u_osched.u_next.next_valid_reg == {`MCQ_CLASSES{1'b0}} &&
      !g_lane[0].u_column.u_osched.u_side.side_valid_reg;
  wire [N-1:0] cur_sel = g_lane[0].u_column.u_osched.u_cmd.cur_sel_reg;
  wire [N-1:0] cur_read_sel = g_lane[0].u_column.u_osched.u_cmd.cur_read_sel_reg;
  wire [N-1:0] cur_free_sel = g_lane[0].u_column.u_osched.u_cmd.cur_free_sel_reg;
  wire cur_row_gang = g_lane[0].u_column.u_osched.u_cmd.cur_row_gang_reg;
  wire [N-1:0] cmd_read_sel = g_lane[0].u_column.u_osched.u_cmd.cmd_read_sel_reg;
  wire [N-1:0] cmd_free_sel = g_lane[0].u_column.u_osched.u_cmd.cmd_free_sel_reg;
  wire cmd_row_gang = g_lane[0].u_column.u_osched.u_cmd.cmd_row_gang_reg;

  always @(*) begin
    if (!rst) begin
      // The settings take one cycle after reset to load
      l_gang_settings :
      assert ((row_gang_setting == {N{1'b1}} && set_rows_setting == SCHED_SET_ROWS &&
               store_forward_setting == {N{1'b0}} && gang_leader_setting == SCHED_LEADER &&
               !gang_member_setting) ||
              (row_gang_setting == {N{1'b0}} && set_rows_setting == {N{1'b0}} &&
               store_forward_setting == {N{1'b0}} && !gang_leader_setting &&
               !gang_member_setting && sched_idle));

      l_cur_sel :
      assert ((cur_sel & ~LEADER_ROW) == {N{1'b0}} && cur_row_gang == cur_sel[0] &&
              cur_free_sel == ({N{cur_sel[0]}} & SET_ROWS) &&
              (cur_read_sel & ~SET_ROWS) == {N{1'b0}} &&
              (cur_read_sel & (cur_read_sel - 1'b1)) == {N{1'b0}} &&
              (cur_read_sel != {N{1'b0}}) == cur_sel[0]);

      l_cmd_sel :
      assert ((cmd_read_sel & ~SET_ROWS) == {N{1'b0}} &&
              (cmd_read_sel & (cmd_read_sel - 1'b1)) == {N{1'b0}} &&
              (cmd_free_sel == {N{1'b0}} || cmd_free_sel == SET_ROWS) &&
              (cmd_row_gang || (cmd_read_sel == {N{1'b0}} && cmd_free_sel == {N{1'b0}})));
    end
  end

`ifdef MCQ_FORMAL_GANG_OUTPUT
  // Members hold the leader's commands and counts
  generate
    for (lane = 1; lane < LANES; lane = lane + 1) begin : g_member_state
      always @(*) begin
        if (!rst) begin
          l_member_command :
          assert (g_lane[lane].u_column.g_row[lane].u_xpoint.cmd_valid_reg ==
                  g_lane[0].u_column.g_row[0].u_xpoint.cmd_valid_reg &&
                  g_lane[lane].u_column.g_row[lane].u_xpoint.cmd_op_reg ==
                  g_lane[0].u_column.g_row[0].u_xpoint.cmd_op_reg &&
                  g_lane[lane].u_column.g_row[lane].u_xpoint.cmd_class_reg ==
                  g_lane[0].u_column.g_row[0].u_xpoint.cmd_class_reg &&
                  g_lane[lane].u_column.g_row[lane].u_xpoint.cmd_words_reg ==
                  g_lane[0].u_column.g_row[0].u_xpoint.cmd_words_reg &&
                  g_lane[lane].u_column.g_row[lane].u_xpoint.dep_valid_reg ==
                  g_lane[0].u_column.g_row[0].u_xpoint.dep_valid_reg &&
                  g_lane[lane].u_column.g_row[lane].u_xpoint.rd_valid_reg ==
                  g_lane[0].u_column.g_row[0].u_xpoint.rd_valid_reg &&
                  g_lane[lane].u_column.g_row[lane].u_xpoint.slice_free_reg ==
                  g_lane[0].u_column.g_row[0].u_xpoint.slice_free_reg);

          l_member_counts :
          assert (g_set[lane].used == g_set[0].used &&
                  g_set[lane].head_reads == g_set[0].head_reads);
        end
      end
    end
  endgenerate
`endif
`endif

`ifdef MCQ_FORMAL_COVER
  // Catch a write of the set past the region end
  // The class still holds words and has freed some, so its pointers did not
  // return to the base on the way.
  wire [CLASSES_USED-1:0] set_wrap;

  generate
    for (class_index = 0; class_index < CLASSES_USED; class_index = class_index + 1) begin : g_wrap
      localparam [ADDR_W-1:0] REGION_LAST = class_index * REGION_WORDS + REGION_WORDS - 1;

      assign set_wrap[class_index] =
          g_lane[0].u_column.g_row[0].u_xpoint.g_class[class_index].u_class.word_write &&
          g_lane[0].u_column.g_row[0].u_xpoint.g_class[class_index].u_class.wr_ptr_reg == REGION_LAST &&
          g_lane[0].u_column.g_row[0].u_xpoint.g_class[class_index].u_class.rd_ptr_reg !=
          REGION_LAST - (REGION_WORDS - 1) &&
          g_set[0].used[class_index*USED_W+:USED_W] != {USED_W{1'b0}} &&
          g_set[3].word_write;
    end
  endgenerate

  always @(*) begin
    if (!rst) begin
      c_set_wrap : cover (|set_wrap);
      c_set_departs : cover (g_set[0].depart && g_set[0].used != 0);
`ifdef MCQ_FORMAL_GANG_OUTPUT
      c_second_packet_leaves : cover (&lane_second_done);
      c_pad_leaves : cover (lane_pad_seen[3]);
`endif
    end
  end
`endif

endmodule
