// Column proof harness

`include "mcq_defs.vh"

module mcq_formal_column (
    input wire                                   clk,
    input wire [             `MCQ_NUM_PORTS-1:0] in_valid,
    input wire [             `MCQ_NUM_PORTS-1:0] in_sel,
    input wire [`MCQ_NUM_PORTS*`MCQ_CLASS_W-1:0] in_class,
    input wire [`MCQ_NUM_PORTS*`MCQ_UNITS_W-1:0] in_units,
    input wire [             `MCQ_NUM_PORTS-1:0] in_mark,
    input wire [             `MCQ_NUM_PORTS-1:0] in_cut,
    input wire [             `MCQ_NUM_PORTS-1:0] in_error,
    input wire                                   in_ct_enable,
    input wire [        `MCQ_COL_MODE_THR_W-1:0] in_ct_threshold,
    input wire [`MCQ_CLASSES*`MCQ_QUANTUM_W-1:0] in_quanta,
    input wire                                   in_out_enable,
    input wire [             `MCQ_NUM_PORTS-1:0] in_row_discard,
    input wire                                   in_hol_tick,
    input wire [                            1:0] in_hol_timeout,
    input wire                                   in_tready,
    input wire                                   in_pick_first,
    input wire                                   in_pick_second,
    input wire [     $clog2(`MCQ_NUM_PORTS)-1:0] in_track_row,
    input wire                                   in_track_class
);

  localparam N = `MCQ_NUM_PORTS;
  localparam ROW_W = $clog2(N);
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam UNITS_W = `MCQ_UNITS_W;
  localparam USED_W = `MCQ_XP_USED_W;
  localparam COUNT_W = 6;

  // Two classes of 8 words each, packets of 1 to MCQ_FORMAL_MAX_WORDS words
  localparam CLASSES_USED = 2;
  localparam [USED_W-1:0] REGION_WORDS = 8;
  localparam [WORDS_W-1:0] MAX_WORDS = `MCQ_FORMAL_MAX_WORDS;
  localparam [UNITS_W-1:0] MAX_UNITS = MAX_WORDS * 8;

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
  reg [                      ROW_W-1:0] track_row_reg;
  reg                                   track_class_reg;

  always @(posedge clk) begin
    if (rst) begin
      ct_enable_reg    <= in_ct_enable;
      ct_threshold_reg <= in_ct_threshold;
      quanta_reg       <= in_quanta;
      hol_timeout_reg  <= in_hol_timeout;
      track_row_reg    <= in_track_row;
      track_class_reg  <= in_track_class;
    end
  end

  // Row bus drivers
  wire [            N-1:0] row_valid;
  wire [            N-1:0] row_sel;
  wire [            N-1:0] row_first;
  wire [            N-1:0] row_last;
  wire [N*`MCQ_CODE_W-1:0] row_data;
  wire [    N*CLASS_W-1:0] row_class;
  wire [    N*WORDS_W-1:0] row_words;
  wire [    N*UNITS_W-1:0] row_units;
  wire [            N-1:0] row_mark;
  wire [            N-1:0] row_error;
  wire [            N-1:0] row_first_tracked;
  wire [            N-1:0] row_second_tracked;

  // Command bus as the crosspoints apply it, one cycle after the scheduler
  reg  [            N-1:0] apply_sel_reg;
  reg                      apply_op_reg;
  reg  [      CLASS_W-1:0] apply_class_reg;
  reg  [      WORDS_W-1:0] apply_words_reg;

  always @(posedge clk) begin
    if (rst) begin
      apply_sel_reg <= {N{1'b0}};
    end else begin
      apply_sel_reg <= u_column.cmd_sel;
    end
    apply_op_reg    <= u_column.cmd_op;
    apply_class_reg <= u_column.cmd_class;
    apply_words_reg <= u_column.cmd_words;
  end

  // Tracked pair of one row and class
  reg                               first_chosen_reg;
  reg                               first_open_reg;
  reg  [               COUNT_W-1:0] first_ahead_reg;
  reg  [               WORDS_W-1:0] first_written_reg;
  reg                               first_complete_reg;
  reg  [               WORDS_W-1:0] first_freed_reg;
  reg                               first_read_reg;
  reg                               first_departed_reg;
  reg                               first_discarded_reg;
  reg                               second_chosen_reg;
  reg                               second_open_reg;

  wire [ USED_W*N*CLASSES_USED-1:0] occupancy;
  wire [COUNT_W*N*CLASSES_USED-1:0] undeparted;
  wire [COUNT_W*N*CLASSES_USED-1:0] complete_undeparted;
  wire [        N*CLASSES_USED-1:0] region_wrap;
  wire [                     N-1:0] read_and_discard;

  genvar row;
  genvar class_index;

  generate
    for (row = 0; row < N; row = row + 1) begin : g_row
      reg                         open_reg;
      reg  [         CLASS_W-1:0] class_reg;
      reg  [         WORDS_W-1:0] words_reg;
      reg  [         UNITS_W-1:0] units_reg;
      reg                         sel_reg;
      reg                         mark_reg;
      reg  [         WORDS_W-1:0] count_reg;
      reg                         first_tracked_reg;
      reg                         second_tracked_reg;
      wire [         UNITS_W-1:0] packet_units;
      wire [         WORDS_W-1:0] words;
      wire [         CLASS_W-1:0] class_now;
      wire                        sel_now;
      wire [         WORDS_W-1:0] count_now;
      wire                        last_now;
      wire                        tracked_start;
      wire                        pick_first;
      wire                        pick_second;
      wire [     `MCQ_LANE_W-1:0] lane_data;
      wire [`MCQ_LANE_CODE_W-1:0] lane_code;

      assign packet_units = in_units[row*UNITS_W+:UNITS_W];
      assign words = WORDS_W'((packet_units + 7'd7) >> 3);
      assign class_now = open_reg ? class_reg : in_class[row*CLASS_W+:CLASS_W];
      assign sel_now = open_reg ? sel_reg : in_sel[row];
      assign count_now = open_reg ? count_reg + 1'b1 : {{(WORDS_W - 1) {1'b0}}, 1'b1};
      assign last_now = count_now == row_words[row*WORDS_W+:WORDS_W] || in_cut[row];

      // Drive the row bus
      assign row_valid[row] = in_valid[row] && !rst;
      assign row_first[row] = !open_reg;
      assign row_last[row] = last_now;
      assign row_class[row*CLASS_W+:CLASS_W] = class_now;
      assign row_words[row*WORDS_W+:WORDS_W] = open_reg ? words_reg : words;
      assign row_units[row*UNITS_W+:UNITS_W] = open_reg ? units_reg : packet_units;
      assign row_mark[row] = open_reg ? mark_reg : in_mark[row];
      assign row_sel[row] = sel_now;
      assign row_error[row] = last_now && (in_error[row] || count_now != row_words[row*WORDS_W+:WORDS_W]);

      // Mark the words of the tracked packets in data bits 0 and 1
      // Only the order proof reads the marks. The others write zero data, so
      // their RAMs can keep just the descriptor width.
      assign tracked_start = row_valid[row] && !open_reg && sel_now &&
          row == track_row_reg && class_now == {1'b0, track_class_reg};
      assign pick_first = tracked_start && in_pick_first && !first_chosen_reg;
      assign pick_second = tracked_start && in_pick_second && first_chosen_reg &&
          !first_open_reg && !second_chosen_reg;
      assign row_first_tracked[row] = open_reg ? first_tracked_reg : pick_first;
      assign row_second_tracked[row] = open_reg ? second_tracked_reg : pick_second;
`ifdef MCQ_FORMAL_ORDER
      assign lane_data = {62'd0, row_second_tracked[row], row_first_tracked[row]};
`else
      assign lane_data = {`MCQ_LANE_W{1'b0}};
`endif

      mcq_secded_enc u_enc (
          .data(lane_data),
          .code(lane_code)
      );

      assign row_data[row*`MCQ_CODE_W+:`MCQ_CODE_W] = {
        {(`MCQ_CODE_W - `MCQ_LANE_CODE_W) {1'b0}}, lane_code
      };

      always @(posedge clk) begin
        if (rst) begin
          open_reg           <= 1'b0;
          count_reg          <= {WORDS_W{1'b0}};
          first_tracked_reg  <= 1'b0;
          second_tracked_reg <= 1'b0;
        end else if (row_valid[row]) begin
          open_reg           <= !last_now;
          count_reg          <= count_now;
          first_tracked_reg  <= row_first_tracked[row];
          second_tracked_reg <= row_second_tracked[row];
        end
        if (row_valid[row] && !open_reg) begin
          class_reg <= in_class[row*CLASS_W+:CLASS_W];
          words_reg <= words;
          units_reg <= packet_units;
          sel_reg   <= in_sel[row];
          mark_reg  <= in_mark[row];
        end
      end

      // Packet rules of the row bus
      // Header fields hold for the whole packet, the length is 1 to MAX_WORDS
      // words, and a packet cut short ends with its error flag set.
      always @(*) begin
        if (!rst && row_valid[row] && !open_reg) begin
          assume (packet_units != {UNITS_W{1'b0}});
          assume (packet_units <= MAX_UNITS);
          assume (in_class[row*CLASS_W+:CLASS_W] < CLASSES_USED);
`ifdef MCQ_FORMAL_PROGRESS
          // Class 0 is strict, so a proof for class 1 runs without class 0
          assume (in_class[row*CLASS_W+:CLASS_W] >= `MCQ_FORMAL_PROGRESS_CLASS);
`endif
        end
`ifdef MCQ_FORMAL_NO_GAPS
        if (!rst && open_reg) begin
          assume (in_valid[row]);
        end
`endif
      end

`ifdef MCQ_FORMAL_COVER
      // Note the reads and discards applied in this row
      reg read_seen_reg;
      reg discard_seen_reg;

      always @(posedge clk) begin
        if (rst) begin
          read_seen_reg    <= 1'b0;
          discard_seen_reg <= 1'b0;
        end else if (apply_sel_reg[row]) begin
          if (apply_op_reg == `MCQ_OP_READ) begin
            read_seen_reg <= 1'b1;
          end else begin
            discard_seen_reg <= 1'b1;
          end
        end
      end

      assign read_and_discard[row] = read_seen_reg && discard_seen_reg;
`endif

      // Row bookkeeping per class
      for (
          class_index = 0; class_index < CLASSES_USED; class_index = class_index + 1
      ) begin : g_class
        localparam INDEX = row * CLASSES_USED + class_index;

        reg  [ USED_W-1:0] occupancy_reg;
        reg  [COUNT_W-1:0] undeparted_reg;
        reg  [COUNT_W-1:0] complete_undeparted_reg;
        wire               write_here;
        wire               start_here;
        wire               end_here;
        wire               apply_here;
        wire [ USED_W-1:0] freed_here;
        wire               depart_here;

        assign write_here = row_valid[row] && sel_now && class_now == class_index;
        assign start_here = write_here && !open_reg;
        assign end_here = write_here && last_now;
        assign apply_here = apply_sel_reg[row] && apply_class_reg == class_index;
        assign freed_here = !apply_here ? {USED_W{1'b0}} :
            apply_op_reg == `MCQ_OP_DISCARD ? {{(USED_W - WORDS_W) {1'b0}}, apply_words_reg} :
            {{(USED_W - 1) {1'b0}}, 1'b1};
        assign depart_here = u_column.m_dep_valid[row] &&
            u_column.m_dep_class[row*CLASS_W+:CLASS_W] == class_index;

        always @(posedge clk) begin
          if (rst) begin
            occupancy_reg           <= {USED_W{1'b0}};
            undeparted_reg          <= {COUNT_W{1'b0}};
            complete_undeparted_reg <= {COUNT_W{1'b0}};
          end else begin
            occupancy_reg <= occupancy_reg + {{(USED_W - 1) {1'b0}}, write_here} - freed_here;
            undeparted_reg <= undeparted_reg + {{(COUNT_W - 1) {1'b0}}, start_here} -
                {{(COUNT_W - 1) {1'b0}}, depart_here};
            complete_undeparted_reg <= complete_undeparted_reg +
                {{(COUNT_W - 1) {1'b0}}, end_here} - {{(COUNT_W - 1) {1'b0}}, depart_here};
          end
        end

        assign occupancy[INDEX*USED_W+:USED_W] = occupancy_reg;
        assign undeparted[INDEX*COUNT_W+:COUNT_W] = undeparted_reg;
        assign complete_undeparted[INDEX*COUNT_W+:COUNT_W] = complete_undeparted_reg;

        // The adapter sends a packet only into free space of its class
        always @(*) begin
          if (!rst && start_here) begin
            assume ({{(USED_W - WORDS_W) {1'b0}}, words} <= REGION_WORDS - occupancy_reg);
          end
        end

`ifdef MCQ_FORMAL_ONCE
        // Never free more words than the class holds
        always @(*) begin
          if (!rst) begin
            a_no_double_free : assert (freed_here <= occupancy_reg);
          end
        end

        // Occupancy equals the words charged minus the words freed
        always @(*) begin
          if (!rst) begin
            a_occupancy :
            assert (u_column.g_row[row].u_xpoint.class_used[class_index*USED_W+:USED_W] ==
                    occupancy_reg);
          end
        end

        // Every departure belongs to a packet whose last word is written
        always @(*) begin
          if (!rst && depart_here) begin
            a_departure_once : assert (complete_undeparted_reg != {COUNT_W{1'b0}});
          end
        end
`endif

`ifdef MCQ_FORMAL_COVER
        // Catch a write that wraps past the region end while the class still
        // holds words and has freed some, so the pointers did not return to
        // the base on the way.
        localparam [`MCQ_XP_ADDR_W-1:0] REGION_LAST = class_index * REGION_WORDS + REGION_WORDS - 1;

        assign region_wrap[INDEX] =
            u_column.g_row[row].u_xpoint.g_class[class_index].u_class.word_write &&
            u_column.g_row[row].u_xpoint.g_class[class_index].u_class.wr_ptr_reg == REGION_LAST &&
            u_column.g_row[row].u_xpoint.g_class[class_index].u_class.rd_ptr_reg !=
            REGION_LAST - (REGION_WORDS - 1) &&
            occupancy_reg != {USED_W{1'b0}};
`endif

`ifdef MCQ_FORMAL_CUT_THROUGH
        // Read only a word that is written and not freed
        always @(*) begin
          if (!rst && u_column.g_row[row].u_xpoint.read_apply &&
              u_column.g_row[row].u_xpoint.cmd_class_reg == class_index) begin
            a_read_written :
            assert (u_column.g_row[row].u_xpoint.class_used[class_index*USED_W+:USED_W] !=
                    {USED_W{1'b0}});
          end
        end
`endif
      end
    end
  endgenerate

  // Column under proof
  wire [`MCQ_WORD_W-1:0] m_axis_tdata;
  wire                   m_axis_tvalid;
  wire                   m_axis_tlast;
  wire                   m_axis_tuser;
  wire                   m_axis_tready;
  wire                   out_enable;
  wire [          N-1:0] row_discard;
  wire                   hol_tick;

`ifdef MCQ_FORMAL_PROGRESS
  assign m_axis_tready = 1'b1;
  assign out_enable    = 1'b1;
  assign row_discard   = {N{1'b0}};
  assign hol_tick      = 1'b0;
`else
  assign m_axis_tready = in_tready;
  assign out_enable    = in_out_enable;
  assign row_discard   = in_row_discard;
  assign hol_tick      = in_hol_tick;
`endif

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
      .s_row_beat_first     ({N{1'b0}}),
      .s_row_beat_last      ({N{1'b0}}),
      .s_row_beats          ({(N * WORDS_W) {1'b0}}),
      .cfg_col_gang         (1'b0),
      .cfg_col_lane         (2'd0),
      .s_set_clear          ({N{1'b0}}),
      .m_set_clear          (),
      .cfg_row_mode         ({N{`MCQ_MODE_TWO}}),
      .cfg_row_base         ({N{7'd0, 7'd0, 7'd8, 7'd0}}),
      .cfg_row_size         ({N{8'd0, 8'd0, REGION_WORDS, REGION_WORDS}}),
      .cfg_ct_enable        (ct_enable_reg),
      .cfg_ct_threshold     (ct_threshold_reg),
      .cfg_quanta           (quanta_reg),
      .cfg_out_enable       (out_enable),
      .cfg_row_gang         ({N{1'b0}}),
      .s_gang_credit_return (6'd0),
      .cfg_row_apply        ({N{1'b0}}),
      .ctl_row_discard      (row_discard),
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
      .m_dep_valid          (),
      .m_dep_class          (),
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
      .m_gang_cmd_sel       (),
      .m_gang_cmd_free_sel  (),
      .m_gang_cmd_op        (),
      .m_gang_cmd_class     (),
      .m_gang_cmd_first     (),
      .m_gang_cmd_last      (),
      .m_gang_cmd_words     (),
      .m_gang_cmd_lane_pad  (),
      .m_gang_cmd_row_gang  (),
      .m_gang_meta_valid    (),
      .m_gang_meta_drop     (),
      .m_gang_meta_filler   (),
      .m_gang_meta_row      (),
      .m_gang_credit_return (),
      .m_axis_tdata         (m_axis_tdata),
      .m_axis_tvalid        (m_axis_tvalid),
      .m_axis_tready        (m_axis_tready),
      .m_axis_tlast         (m_axis_tlast),
      .m_axis_tuser         (m_axis_tuser),
      .s_gang_cmd_sel       ({N{1'b0}}),
      .s_gang_cmd_free_sel  ({N{1'b0}}),
      .s_gang_cmd_op        (1'b0),
      .s_gang_cmd_class     ({CLASS_W{1'b0}}),
      .s_gang_cmd_first     (1'b0),
      .s_gang_cmd_last      (1'b0),
      .s_gang_cmd_words     ({WORDS_W{1'b0}}),
      .s_gang_cmd_lane_pad  (4'd0),
      .s_gang_cmd_row_gang  (1'b0),
      .s_gang_meta_valid    (1'b0),
      .s_gang_meta_drop     (1'b0),
      .s_gang_meta_filler   (1'b0),
      .s_gang_meta_row      ({ROW_W{1'b0}}),
      .m_gang_poison        (),
      .s_gang_poison        (3'd0),
      .m_egress_idle        ()
  );

  // Follow the tracked pair through the crosspoint
  localparam TRACK_INDEX_W = ROW_W + 1;

  wire [TRACK_INDEX_W-1:0] track_index;
  wire                     track_start;
  wire                     track_write;
  wire                     track_apply;
  wire                     track_depart;
  wire [      WORDS_W-1:0] track_freed;

  assign track_index = {track_row_reg, track_class_reg};
  assign track_write = row_valid[track_row_reg] && row_first_tracked[track_row_reg];
  assign track_start = track_write && !first_chosen_reg;
  assign track_apply = apply_sel_reg[track_row_reg] && apply_class_reg == {1'b0, track_class_reg};
  assign track_freed = apply_op_reg == `MCQ_OP_DISCARD ? apply_words_reg : 4'd1;
  assign track_depart = u_column.m_dep_valid[track_row_reg] &&
      u_column.m_dep_class[track_row_reg*CLASS_W+:CLASS_W] == {1'b0, track_class_reg};

  wire first_here;
  wire first_depart;

  assign first_here = first_chosen_reg && !first_departed_reg && first_ahead_reg == {COUNT_W{1'b0}};
  assign first_depart = first_here && track_depart;

  always @(posedge clk) begin
    if (rst) begin
      first_chosen_reg    <= 1'b0;
      first_open_reg      <= 1'b0;
      first_ahead_reg     <= {COUNT_W{1'b0}};
      first_written_reg   <= {WORDS_W{1'b0}};
      first_complete_reg  <= 1'b0;
      first_freed_reg     <= {WORDS_W{1'b0}};
      first_read_reg      <= 1'b0;
      first_departed_reg  <= 1'b0;
      first_discarded_reg <= 1'b0;
      second_chosen_reg   <= 1'b0;
      second_open_reg     <= 1'b0;
    end else begin
      if (track_start) begin
        first_chosen_reg <= 1'b1;
        first_ahead_reg  <= undeparted[track_index*COUNT_W+:COUNT_W] -
            {{(COUNT_W - 1) {1'b0}}, track_depart};
      end else if (first_chosen_reg && track_depart && first_ahead_reg != {COUNT_W{1'b0}}) begin
        first_ahead_reg <= first_ahead_reg - 1'b1;
      end
      if (track_write) begin
        first_open_reg    <= !row_last[track_row_reg];
        first_written_reg <= first_written_reg + 1'b1;
        first_complete_reg <= row_last[track_row_reg];
      end
      if (first_here && track_apply) begin
        first_freed_reg <= first_freed_reg + track_freed;
        if (apply_op_reg == `MCQ_OP_READ) begin
          first_read_reg <= 1'b1;
        end
      end
      if (first_depart) begin
        first_departed_reg  <= 1'b1;
        first_discarded_reg <= apply_op_reg == `MCQ_OP_DISCARD;
      end
      if (row_valid[track_row_reg] && row_second_tracked[track_row_reg]) begin
        second_chosen_reg <= 1'b1;
        second_open_reg   <= !row_last[track_row_reg];
      end
    end
  end

`ifdef MCQ_FORMAL_ONCE
  // The tracked packet frees exactly its own words, by reads or by one discard
  always @(*) begin
    if (!rst && first_here && track_apply) begin
      a_read_or_discard : assert (!(apply_op_reg == `MCQ_OP_DISCARD && first_read_reg));
      a_words_freed_once : assert (first_freed_reg + track_freed <= first_written_reg);
    end
    if (!rst && first_depart) begin
      a_words_freed_all :
      assert (first_complete_reg && first_freed_reg + track_freed == first_written_reg);
    end
  end
`endif

`ifdef MCQ_FORMAL_CUT_THROUGH
  // A read of the tracked packet names a word written in an earlier cycle
  always @(*) begin
    if (!rst && first_here && track_apply && apply_op_reg == `MCQ_OP_READ) begin
      a_read_behind_write : assert (first_freed_reg < first_written_reg);
    end
  end
`endif

  // Follow the tracked pair at the egress port
  wire egress_move;
  wire egress_first_word;
  wire egress_second_word;
  reg  egress_first_started_reg;
  reg  egress_first_ended_reg;

  assign egress_move = m_axis_tvalid && m_axis_tready;
  assign egress_first_word = egress_move && m_axis_tdata[0];
  assign egress_second_word = egress_move && m_axis_tdata[1];

  always @(posedge clk) begin
    if (rst) begin
      egress_first_started_reg <= 1'b0;
      egress_first_ended_reg   <= 1'b0;
    end else begin
      if (egress_first_word) begin
        egress_first_started_reg <= 1'b1;
      end
      if (egress_move && m_axis_tlast && (egress_first_started_reg || egress_first_word)) begin
        egress_first_ended_reg <= 1'b1;
      end
    end
  end

`ifdef MCQ_FORMAL_ORDER
  // The second packet never leaves before the first has left or was discarded
  always @(*) begin
    if (!rst && egress_second_word) begin
      a_order : assert (egress_first_ended_reg || first_discarded_reg);
    end
    if (!rst && egress_first_word) begin
      a_first_leaves_once : assert (!egress_first_ended_reg && !first_discarded_reg);
    end
  end
`endif

`ifdef MCQ_FORMAL_GAP
  // No gap inside an egress packet while tready stays high
  reg inside_reg;
  reg ready_run_reg;

  always @(posedge clk) begin
    if (rst) begin
      inside_reg    <= 1'b0;
      ready_run_reg <= 1'b0;
    end else begin
      if (egress_move) begin
        inside_reg    <= !m_axis_tlast;
        ready_run_reg <= !m_axis_tlast;
      end else if (!m_axis_tready) begin
        ready_run_reg <= 1'b0;
      end
    end
  end

  always @(*) begin
    if (!rst && inside_reg && ready_run_reg && m_axis_tready) begin
      a_no_gap : assert (m_axis_tvalid);
    end
  end
`endif

`ifdef MCQ_FORMAL_PROGRESS
  // Wait bound in core cycles, with the link at the core rate and tready
  // high from reset
  localparam BOUND = 8 + (N + 1) * (MAX_WORDS + 2);

  wire [N-1:0] waited_behind_all;

  // Bound the wait of a complete head packet of the class under proof
  generate
    for (row = 0; row < N; row = row + 1) begin : g_progress
      localparam INDEX = row * CLASSES_USED + `MCQ_FORMAL_PROGRESS_CLASS;

      reg  [7:0] wait_reg;
      reg        started_reg;
      wire       command_here;
      wire       depart_here;
      wire       waiting;

      assign command_here = u_column.cmd_sel[row] &&
          u_column.cmd_class == `MCQ_FORMAL_PROGRESS_CLASS;
      assign depart_here = u_column.m_dep_valid[row] &&
          u_column.m_dep_class[row*CLASS_W+:CLASS_W] == `MCQ_FORMAL_PROGRESS_CLASS;
      assign waiting = complete_undeparted[INDEX*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}} &&
          !started_reg && !command_here;

      always @(posedge clk) begin
        if (rst) begin
          wait_reg    <= 8'd0;
          started_reg <= 1'b0;
        end else begin
          wait_reg    <= waiting ? wait_reg + 8'd1 : 8'd0;
          started_reg <= (started_reg && !depart_here) || command_here;
        end
      end

      always @(*) begin
        if (!rst) begin
          a_progress : assert (wait_reg < BOUND);
        end
      end

`ifdef MCQ_FORMAL_COVER
      // Collect the other rows of the class that start while this head waits
      reg [N-1:0] ahead_reg;

      always @(posedge clk) begin
        if (rst || !waiting) begin
          ahead_reg <= {N{1'b0}};
        end else if (u_column.cmd_first && u_column.cmd_class == `MCQ_FORMAL_PROGRESS_CLASS) begin
          ahead_reg <= ahead_reg | u_column.cmd_sel;
        end
      end

      assign waited_behind_all[row] = waiting && (ahead_reg | (1 << row)) == {N{1'b1}};
`endif
    end
  endgenerate

`ifdef MCQ_FORMAL_COVER
  always @(*) begin
    if (!rst) begin
      c_wait_behind_all_rows : cover (|waited_behind_all);
    end
  end
`endif
`endif

`ifdef MCQ_FORMAL_COVER
  // Collect the rows of each class that the round robin starts reading
  wire [CLASSES_USED-1:0] two_rows_granted;

  generate
    for (class_index = 0; class_index < CLASSES_USED; class_index = class_index + 1) begin : g_granted
      reg [N-1:0] granted_reg;

      always @(posedge clk) begin
        if (rst) begin
          granted_reg <= {N{1'b0}};
        end else if (u_column.cmd_first && u_column.cmd_op == `MCQ_OP_READ &&
                      u_column.cmd_class == class_index) begin
          granted_reg <= granted_reg | u_column.cmd_sel;
        end
      end

      assign two_rows_granted[class_index] = (granted_reg & (granted_reg - 1'b1)) != {N{1'b0}};
    end
  endgenerate

  // Reach the corners that give the depth its meaning
  always @(*) begin
    if (!rst) begin
      c_region_wrap : cover (|region_wrap);
      c_read_and_discard : cover (|read_and_discard);
`ifdef MCQ_FORMAL_PROGRESS
      c_two_rows_granted : cover (two_rows_granted[`MCQ_FORMAL_PROGRESS_CLASS]);
`else
      c_two_rows_granted : cover (|two_rows_granted);
`endif
`ifdef MCQ_FORMAL_ORDER
      c_second_leaves : cover (egress_second_word && egress_first_ended_reg);
`endif
`ifdef MCQ_FORMAL_ONCE
      c_first_departs : cover (first_depart && first_read_reg);
`endif
`ifdef MCQ_FORMAL_CUT_THROUGH
      c_read_while_open :
      cover (first_here && track_apply && apply_op_reg == `MCQ_OP_READ && first_open_reg);
`endif
`ifdef MCQ_FORMAL_GAP
      c_packet_leaves_whole : cover (inside_reg && ready_run_reg && egress_move && m_axis_tlast);
`endif
    end
  end
`endif

  // Quanta and settings stay legal
  always @(*) begin
    if (rst) begin
      assume (in_ct_threshold != {`MCQ_COL_MODE_THR_W{1'b0}});
      assume (in_ct_threshold <= MAX_WORDS);
    end
  end

endmodule
