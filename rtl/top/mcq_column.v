// Crossbar column

`include "mcq_defs.vh"

module mcq_column (
    input  wire                                                  core_clk,
    input  wire                                                  core_rst,
    input  wire                                                  link_clk,
    input  wire                                                  link_rst,
    input  wire                                                  link_core_rst,
    input  wire [                            `MCQ_NUM_PORTS-1:0] s_row_valid,
    input  wire [                            `MCQ_NUM_PORTS-1:0] s_row_sel,
    input  wire [                            `MCQ_NUM_PORTS-1:0] s_row_first,
    input  wire [                            `MCQ_NUM_PORTS-1:0] s_row_last,
    input  wire [                `MCQ_NUM_PORTS*`MCQ_CODE_W-1:0] s_row_data,
    input  wire [               `MCQ_NUM_PORTS*`MCQ_CLASS_W-1:0] s_row_class,
    input  wire [               `MCQ_NUM_PORTS*`MCQ_WORDS_W-1:0] s_row_words,
    input  wire [               `MCQ_NUM_PORTS*`MCQ_UNITS_W-1:0] s_row_units,
    input  wire [                            `MCQ_NUM_PORTS-1:0] s_row_mark,
    input  wire [                            `MCQ_NUM_PORTS-1:0] s_row_error,
    input  wire [                `MCQ_NUM_PORTS*`MCQ_TIME_W-1:0] s_row_stamp,
    input  wire [                            `MCQ_NUM_PORTS-1:0] s_row_stamped,
    input  wire [                            `MCQ_NUM_PORTS-1:0] s_row_beat_first,
    input  wire [                            `MCQ_NUM_PORTS-1:0] s_row_beat_last,
    input  wire [               `MCQ_NUM_PORTS*`MCQ_WORDS_W-1:0] s_row_beats,
    input  wire                                                  cfg_col_gang,
    input  wire [                                           1:0] cfg_col_lane,
    input  wire [                            `MCQ_NUM_PORTS-1:0] s_set_clear,
    output wire [                            `MCQ_NUM_PORTS-1:0] m_set_clear,
    input  wire [                `MCQ_NUM_PORTS*`MCQ_MODE_W-1:0] cfg_row_mode,
    input  wire [`MCQ_NUM_PORTS*`MCQ_CLASSES*`MCQ_XP_ADDR_W-1:0] cfg_row_base,
    input  wire [`MCQ_NUM_PORTS*`MCQ_CLASSES*`MCQ_XP_USED_W-1:0] cfg_row_size,
    input  wire                                                  cfg_ct_enable,
    input  wire [                       `MCQ_COL_MODE_THR_W-1:0] cfg_ct_threshold,
    input  wire [               `MCQ_CLASSES*`MCQ_QUANTUM_W-1:0] cfg_quanta,
    input  wire                                                  cfg_out_enable,
    input  wire [                            `MCQ_NUM_PORTS-1:0] cfg_row_gang,
    input  wire [                                           5:0] s_gang_credit_return,
    input  wire [                            `MCQ_NUM_PORTS-1:0] cfg_row_apply,
    input  wire [                            `MCQ_NUM_PORTS-1:0] ctl_row_discard,
    input  wire                                                  ctl_hol_tick,
    input  wire [                            `MCQ_TIMEOUT_W-1:0] cfg_hol_timeout,
    input  wire                                                  cfg_stamp_source,
    input  wire                                                  cfg_mark_enable,
    input  wire [                          `MCQ_MARK_THRS_W-1:0] cfg_mark_threshold,
    input  wire                                                  cfg_inject_arm,
    input  wire [                       `MCQ_INJECT_INDEX_W-1:0] cfg_inject_row,
    input  wire [                                           1:0] cfg_inject_target,
    input  wire [                                           1:0] cfg_inject_lane,
    input  wire                                                  cfg_inject_double,
    input  wire                                                  cfg_inject_generation,
    output wire                                                  m_inject_done,
    output wire [                            `MCQ_NUM_PORTS-1:0] m_row_empty,
    output wire [                            `MCQ_NUM_PORTS-1:0] m_dep_valid,
    output wire [               `MCQ_NUM_PORTS*`MCQ_CLASS_W-1:0] m_dep_class,
    output wire [                            `MCQ_NUM_PORTS-1:0] m_evt_credit_viol,
    output wire [                            `MCQ_NUM_PORTS-1:0] m_evt_desc_corr,
    output wire [                            `MCQ_NUM_PORTS-1:0] m_evt_desc_uncorr,
    output wire                                                  m_evt_data_corr,
    output wire                                                  m_evt_data_uncorr,
    output wire                                                  m_evt_discard,
    output wire [                               `MCQ_DISC_W-1:0] m_evt_discard_reason,
    output wire                                                  m_evt_packet_out,
    output wire [                              `MCQ_CLASS_W-1:0] m_evt_out_class,
    output wire [                                `MCQ_LEN_W-1:0] m_evt_out_bytes,
    output wire                                                  m_evt_out_poisoned,
    output wire                                                  m_evt_res_valid,
    output wire [                              `MCQ_STAMP_W-1:0] m_evt_res_time,
    output wire                                                  m_evt_congested,
    output wire [                            `MCQ_NUM_PORTS-1:0] m_gang_cmd_sel,
    output wire [                            `MCQ_NUM_PORTS-1:0] m_gang_cmd_free_sel,
    output wire                                                  m_gang_cmd_op,
    output wire [                              `MCQ_CLASS_W-1:0] m_gang_cmd_class,
    output wire                                                  m_gang_cmd_first,
    output wire                                                  m_gang_cmd_last,
    output wire [                              `MCQ_WORDS_W-1:0] m_gang_cmd_words,
    output wire [                                           3:0] m_gang_cmd_lane_pad,
    output wire                                                  m_gang_cmd_row_gang,
    output wire                                                  m_gang_meta_valid,
    output wire                                                  m_gang_meta_drop,
    output wire                                                  m_gang_meta_filler,
    output wire [                    $clog2(`MCQ_NUM_PORTS)-1:0] m_gang_meta_row,
    output wire [                                           1:0] m_gang_credit_return,
    output wire [                               `MCQ_WORD_W-1:0] m_axis_tdata,
    output wire                                                  m_axis_tvalid,
    input  wire                                                  m_axis_tready,
    output wire                                                  m_axis_tlast,
    output wire                                                  m_axis_tuser,
    input  wire [                            `MCQ_NUM_PORTS-1:0] s_gang_cmd_sel,
    input  wire [                            `MCQ_NUM_PORTS-1:0] s_gang_cmd_free_sel,
    input  wire                                                  s_gang_cmd_op,
    input  wire [                              `MCQ_CLASS_W-1:0] s_gang_cmd_class,
    input  wire                                                  s_gang_cmd_first,
    input  wire                                                  s_gang_cmd_last,
    input  wire [                              `MCQ_WORDS_W-1:0] s_gang_cmd_words,
    input  wire [                                           3:0] s_gang_cmd_lane_pad,
    input  wire                                                  s_gang_cmd_row_gang,
    input  wire                                                  s_gang_meta_valid,
    input  wire                                                  s_gang_meta_drop,
    input  wire                                                  s_gang_meta_filler,
    input  wire [                    $clog2(`MCQ_NUM_PORTS)-1:0] s_gang_meta_row,
    output wire                                                  m_gang_poison,
    input  wire [                                           2:0] s_gang_poison,
    output wire                                                  m_egress_idle
);

  localparam NUM_PORTS = `MCQ_NUM_PORTS;

  localparam ROW_INDEX_W = $clog2(NUM_PORTS);
  localparam BASE_W = `MCQ_CLASSES * `MCQ_XP_ADDR_W;
  localparam SIZE_W = `MCQ_CLASSES * `MCQ_XP_USED_W;
  localparam GANG_LANES = 4;

  // Crosspoint buses
  wire [                        NUM_PORTS-1:0] push_valid;
  wire [           NUM_PORTS*`MCQ_CLASS_W-1:0] push_class;
  wire [             NUM_PORTS*`MCQ_TAG_W-1:0] push_tag;
  wire [           NUM_PORTS*`MCQ_WORDS_W-1:0] push_words;
  wire [           NUM_PORTS*`MCQ_UNITS_W-1:0] push_units;
  wire [                        NUM_PORTS-1:0] push_mark;
  wire [                        NUM_PORTS-1:0] push_errored;
  wire [                        NUM_PORTS-1:0] push_complete;
  wire [                        NUM_PORTS-1:0] prog_open_valid;
  wire [             NUM_PORTS*`MCQ_TAG_W-1:0] prog_open_tag;
  wire [           NUM_PORTS*`MCQ_WORDS_W-1:0] prog_open_words;
  wire [             NUM_PORTS*`MCQ_TAG_W-1:0] prog_done_tag;
  wire [           NUM_PORTS*`MCQ_WORDS_W-1:0] prog_done_words;
  wire [                        NUM_PORTS-1:0] rd_valid;
  wire [             NUM_PORTS*`MCQ_RAM_W-1:0] rd_data;
  wire [                        NUM_PORTS-1:0] evt_credit_viol;
  wire [                        NUM_PORTS-1:0] evt_desc_corr;
  wire [                        NUM_PORTS-1:0] evt_desc_uncorr;
  wire [           NUM_PORTS*`MCQ_CLASSES-1:0] tmo_valid;
  wire [NUM_PORTS*`MCQ_CLASSES*`MCQ_TAG_W-1:0] tmo_tag;
  wire [                        NUM_PORTS-1:0] inject_done;

  wire [                        NUM_PORTS-1:0] xpoint_empty;
  wire [                        NUM_PORTS-1:0] set_clear;
  wire [                        NUM_PORTS-1:0] leader_set_clear;

  // Own scheduler's command bus and read metadata
  wire [                        NUM_PORTS-1:0] sched_cmd_sel;
  wire [                        NUM_PORTS-1:0] sched_cmd_free_sel;
  wire                                         sched_cmd_op;
  wire [                     `MCQ_CLASS_W-1:0] sched_cmd_class;
  wire                                         sched_cmd_first;
  wire                                         sched_cmd_last;
  wire [                     `MCQ_WORDS_W-1:0] sched_cmd_words;
  wire [                       GANG_LANES-1:0] sched_cmd_lane_pad;
  wire                                         sched_cmd_row_gang;
  wire                                         sched_meta_valid;
  wire                                         sched_meta_first;
  wire                                         sched_meta_last;
  wire                                         sched_meta_drop;
  wire                                         sched_meta_filler;
  wire [                      ROW_INDEX_W-1:0] sched_meta_row;
  wire [                     `MCQ_CLASS_W-1:0] sched_meta_class;
  wire [                                  1:0] sched_credit_return;

  // Command bus
  wire [                        NUM_PORTS-1:0] cmd_sel;
  wire [                        NUM_PORTS-1:0] cmd_free_sel;
  wire                                         cmd_op;
  wire [                     `MCQ_CLASS_W-1:0] cmd_class;
  wire                                         cmd_first;
  wire                                         cmd_last;
  wire [                     `MCQ_WORDS_W-1:0] cmd_words;
  wire [                       GANG_LANES-1:0] cmd_lane_pad;

  // Read metadata and egress credit
  wire                                         meta_valid;
  wire                                         meta_first;
  wire                                         meta_last;
  wire                                         meta_drop;
  wire                                         meta_filler;
  wire [                      ROW_INDEX_W-1:0] meta_row;
  wire [                     `MCQ_CLASS_W-1:0] meta_class;
  wire                                         meta_pad;
  wire [                                  1:0] eg_credit_return;
  wire                                         evt_data_corr;
  wire                                         evt_data_uncorr;
  wire                                         age_tick;

  genvar row;

  // Copy the switch-wide controls into the column
  // One register outside would drive every crosspoint of the switch: the
  // timeout limit from the register block, the head-of-line tick from the
  // drain unit and the injection settings from the statistics unit. A copy
  // per column cuts those nets, and each of them takes effect one core cycle
  // later. The injection settings are copied together, so that an arming
  // never meets the settings of another write. The column reader's age tick
  // is registered here as well, because it fans out to all the crosspoints
  // of the column, which then see it in the same cycle. The marking settings
  // are copied for the same fan-out.
  reg     [  `MCQ_TIMEOUT_W-1:0] hol_timeout_reg;
  reg                            stamp_source_reg;
  reg                            mark_enable_reg;
  reg     [`MCQ_MARK_THRS_W-1:0] mark_threshold_reg;
  reg                            hol_tick_reg;
  reg                            age_tick_reg;
  reg     [       NUM_PORTS-1:0] inject_arm_reg;
  reg     [                 1:0] inject_target_reg;
  reg     [                 1:0] inject_lane_reg;
  reg                            inject_double_reg;
  reg                            inject_generation_reg;

  integer                        arm_row;

  always @(posedge core_clk) begin
    if (core_rst) begin
      hol_timeout_reg       <= {`MCQ_TIMEOUT_W{1'b0}};
      stamp_source_reg      <= 1'b0;
      mark_enable_reg       <= 1'b0;
      mark_threshold_reg    <= {`MCQ_MARK_THRS_W{1'b0}};
      hol_tick_reg          <= 1'b0;
      age_tick_reg          <= 1'b0;
      inject_arm_reg        <= {NUM_PORTS{1'b0}};
      inject_target_reg     <= 2'd0;
      inject_lane_reg       <= 2'd0;
      inject_double_reg     <= 1'b0;
      inject_generation_reg <= 1'b0;
    end else begin
      hol_timeout_reg       <= cfg_hol_timeout;
      stamp_source_reg      <= cfg_stamp_source;
      mark_enable_reg       <= cfg_mark_enable;
      mark_threshold_reg    <= cfg_mark_threshold;
      hol_tick_reg          <= ctl_hol_tick;
      age_tick_reg          <= age_tick;
      inject_target_reg     <= cfg_inject_target;
      inject_lane_reg       <= cfg_inject_lane;
      inject_double_reg     <= cfg_inject_double;
      inject_generation_reg <= cfg_inject_generation;
      for (arm_row = 0; arm_row < NUM_PORTS; arm_row = arm_row + 1) begin
        inject_arm_reg[arm_row] <= cfg_inject_arm && cfg_inject_row == arm_row[`MCQ_INJECT_INDEX_W-1:0];
      end
    end
  end

  // Free on the last or discard command of a port packet

  // Place the crosspoints of this column
  generate
    for (row = 0; row < NUM_PORTS; row = row + 1) begin : g_row
      localparam ROW_LANE = row % 4;
      localparam LEADER_ROW = row - row % 4;

      // Take a set's clear from its leader
      // A gang column's leader crosspoint sits in the gang's first column,
      // and an input gang's in its first row.
      assign leader_set_clear[row] = cfg_col_gang ?
          s_set_clear[cfg_row_gang[row] ? LEADER_ROW : row] : set_clear[LEADER_ROW];

      mcq_xpoint u_xpoint (
          .clk                (core_clk),
          .rst                (core_rst),
          .s_row_valid        (s_row_valid[row]),
          .s_row_sel          (s_row_sel[row]),
          .s_row_first        (s_row_first[row]),
          .s_row_last         (s_row_last[row]),
          .s_row_data         (s_row_data[row*`MCQ_CODE_W+:`MCQ_CODE_W]),
          .s_row_class        (s_row_class[row*`MCQ_CLASS_W+:`MCQ_CLASS_W]),
          .s_row_words        (s_row_words[row*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .s_row_units        (s_row_units[row*`MCQ_UNITS_W+:`MCQ_UNITS_W]),
          .s_row_mark         (s_row_mark[row]),
          .s_row_error        (s_row_error[row]),
          .s_row_stamp        (s_row_stamp[row*`MCQ_TIME_W+:`MCQ_TIME_W]),
          .s_row_stamped      (s_row_stamped[row]),
          .s_row_beat_first   (s_row_beat_first[row]),
          .s_row_beat_last    (s_row_beat_last[row]),
          .s_row_beats        (s_row_beats[row*`MCQ_WORDS_W+:2]),
          .cfg_mode           (cfg_row_mode[row*`MCQ_MODE_W+:`MCQ_MODE_W]),
          .cfg_base           (cfg_row_base[row*BASE_W+:BASE_W]),
          .cfg_size           (cfg_row_size[row*SIZE_W+:SIZE_W]),
          .cfg_ct_enable      (cfg_ct_enable),
          .cfg_ct_threshold   (cfg_ct_threshold),
          .cfg_row_gang       (cfg_row_gang[row]),
          .cfg_row_lane       (ROW_LANE[1:0]),
          .cfg_col_gang       (cfg_col_gang),
          .cfg_col_lane       (cfg_col_lane),
          .s_apply            (cfg_row_apply[row]),
          .s_drain_discard    (ctl_row_discard[row]),
          .s_hol_tick         (hol_tick_reg),
          .s_age_tick         (age_tick_reg),
          .cfg_hol_timeout    (hol_timeout_reg),
          .cfg_mark_enable    (mark_enable_reg),
          .cfg_mark_threshold (mark_threshold_reg),
          .s_inject_arm       (inject_arm_reg[row]),
          .s_inject_target    (inject_target_reg),
          .s_inject_lane      (inject_lane_reg),
          .s_inject_double    (inject_double_reg),
          .s_inject_generation(inject_generation_reg),
          .s_cmd_valid        (cmd_sel[row]),
          .s_cmd_op           (cmd_op),
          .s_cmd_class        (cmd_class),
          .s_cmd_first        (cmd_first),
          .s_cmd_last         (cmd_last),
          .s_cmd_words        (cmd_words),
          .s_cmd_free         (cmd_free_sel[row]),
          .s_set_clear        (leader_set_clear[row]),
          .m_push_valid       (push_valid[row]),
          .m_push_class       (push_class[row*`MCQ_CLASS_W+:`MCQ_CLASS_W]),
          .m_push_tag         (push_tag[row*`MCQ_TAG_W+:`MCQ_TAG_W]),
          .m_push_words       (push_words[row*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .m_push_units       (push_units[row*`MCQ_UNITS_W+:`MCQ_UNITS_W]),
          .m_push_mark        (push_mark[row]),
          .m_push_errored     (push_errored[row]),
          .m_push_complete    (push_complete[row]),
          .m_prog_open_valid  (prog_open_valid[row]),
          .m_prog_open_tag    (prog_open_tag[row*`MCQ_TAG_W+:`MCQ_TAG_W]),
          .m_prog_open_words  (prog_open_words[row*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .m_prog_done_tag    (prog_done_tag[row*`MCQ_TAG_W+:`MCQ_TAG_W]),
          .m_prog_done_words  (prog_done_words[row*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .m_rd_valid         (rd_valid[row]),
          .m_rd_data          (rd_data[row*`MCQ_RAM_W+:`MCQ_RAM_W]),
          .m_dep_valid        (m_dep_valid[row]),
          .m_dep_class        (m_dep_class[row*`MCQ_CLASS_W+:`MCQ_CLASS_W]),
          .m_evt_credit_viol  (evt_credit_viol[row]),
          .m_evt_desc_corr    (evt_desc_corr[row]),
          .m_evt_desc_uncorr  (evt_desc_uncorr[row]),
          .m_tmo_valid        (tmo_valid[row*`MCQ_CLASSES+:`MCQ_CLASSES]),
          .m_tmo_tag          (tmo_tag[row*`MCQ_CLASSES*`MCQ_TAG_W+:`MCQ_CLASSES*`MCQ_TAG_W]),
          .m_inject_done      (inject_done[row]),
          .m_set_clear        (set_clear[row]),
          .m_empty            (xpoint_empty[row])
      );
    end
  endgenerate

  // Output scheduler
  mcq_osched #(
      .NUM_PORTS(NUM_PORTS)
  ) u_osched (
      .clk                 (core_clk),
      .rst                 (core_rst),
      .s_push_valid        (push_valid),
      .s_push_class        (push_class),
      .s_push_tag          (push_tag),
      .s_push_words        (push_words),
      .s_push_units        (push_units),
      .s_push_mark         (push_mark),
      .s_push_errored      (push_errored),
      .s_push_complete     (push_complete),
      .s_prog_open_valid   (prog_open_valid),
      .s_prog_open_tag     (prog_open_tag),
      .s_prog_open_words   (prog_open_words),
      .s_prog_done_tag     (prog_done_tag),
      .s_prog_done_words   (prog_done_words),
      .s_tmo_valid         (tmo_valid),
      .s_tmo_tag           (tmo_tag),
      .s_eg_credit_return  (sched_credit_return),
      .cfg_ct_enable       (cfg_ct_enable),
      .cfg_ct_threshold    (cfg_ct_threshold),
      .cfg_quanta          (cfg_quanta),
      .cfg_out_enable      (cfg_out_enable),
      .ctl_row_discard     (ctl_row_discard),
      .cfg_row_gang        (cfg_row_gang),
      .cfg_col_gang        (cfg_col_gang),
      .cfg_col_lane        (cfg_col_lane),
      .s_gang_credit_return(s_gang_credit_return),
      .m_cmd_sel           (sched_cmd_sel),
      .m_cmd_free_sel      (sched_cmd_free_sel),
      .m_cmd_lane_pad      (sched_cmd_lane_pad),
      .m_cmd_row_gang      (sched_cmd_row_gang),
      .m_cmd_op            (sched_cmd_op),
      .m_cmd_class         (sched_cmd_class),
      .m_cmd_first         (sched_cmd_first),
      .m_cmd_last          (sched_cmd_last),
      .m_cmd_words         (sched_cmd_words),
      .m_meta_valid        (sched_meta_valid),
      .m_meta_first        (sched_meta_first),
      .m_meta_last         (sched_meta_last),
      .m_meta_drop         (sched_meta_drop),
      .m_meta_filler       (sched_meta_filler),
      .m_meta_row          (sched_meta_row),
      .m_meta_class        (sched_meta_class),
      .m_evt_discard       (m_evt_discard),
      .m_evt_discard_reason(m_evt_discard_reason),
      .m_egress_idle       (m_egress_idle)
  );

  // Broadcast the commands to the other lanes of an output gang
  assign m_gang_cmd_sel = sched_cmd_sel;
  assign m_gang_cmd_free_sel = sched_cmd_free_sel;
  assign m_gang_cmd_op = sched_cmd_op;
  assign m_gang_cmd_class = sched_cmd_class;
  assign m_gang_cmd_first = sched_cmd_first;
  assign m_gang_cmd_last = sched_cmd_last;
  assign m_gang_cmd_words = sched_cmd_words;
  assign m_gang_cmd_lane_pad = sched_cmd_lane_pad;
  assign m_gang_cmd_row_gang = sched_cmd_row_gang;
  assign m_gang_meta_valid = sched_meta_valid;
  assign m_gang_meta_drop = sched_meta_drop;
  assign m_gang_meta_filler = sched_meta_filler;
  assign m_gang_meta_row = sched_meta_row;

  // Map the leader's rows onto this lane
  // An input-gang packet sits in row 4g+j of lane j's column, where the
  // leader's command names row 4g. A port row is the same in every lane.
  wire                   member;
  wire [ GANG_LANES-1:0] lane_onehot;
  wire [  NUM_PORTS-1:0] member_sel;
  wire [  NUM_PORTS-1:0] member_free_sel;
  reg  [ROW_INDEX_W-1:0] lane_row;
  wire [ROW_INDEX_W-1:0] member_row;

  assign member      = cfg_col_gang && cfg_col_lane != 2'd0;
  assign lane_onehot = {{(GANG_LANES - 1) {1'b0}}, 1'b1} << cfg_col_lane;

  always @(*) begin
    lane_row      = {ROW_INDEX_W{1'b0}};
    lane_row[1:0] = cfg_col_lane;
  end

  generate
    for (row = 0; row < NUM_PORTS; row = row + 1) begin : g_member_row
      localparam LEADER_ROW = row - row % GANG_LANES;

      assign member_sel[row] = s_gang_cmd_row_gang ?
          lane_onehot[row%GANG_LANES] && s_gang_cmd_sel[LEADER_ROW] : s_gang_cmd_sel[row];
      assign member_free_sel[row] = s_gang_cmd_row_gang ?
          lane_onehot[row%GANG_LANES] && s_gang_cmd_free_sel[LEADER_ROW] : s_gang_cmd_free_sel[row];
    end
  endgenerate

  assign member_row = s_gang_cmd_row_gang ? s_gang_meta_row | lane_row : s_gang_meta_row;

  // Follow the leader's commands in a member column
  // The first, last and class of a read are taken from the command bus,
  // which the leader's scheduler drives with the same bits as its metadata.
  assign cmd_sel = member ? member_sel : sched_cmd_sel;
  assign cmd_free_sel = member ? member_free_sel : sched_cmd_free_sel;
  assign cmd_op = member ? s_gang_cmd_op : sched_cmd_op;
  assign cmd_class = member ? s_gang_cmd_class : sched_cmd_class;
  assign cmd_first = member ? s_gang_cmd_first : sched_cmd_first;
  assign cmd_last = member ? s_gang_cmd_last : sched_cmd_last;
  assign cmd_words = member ? s_gang_cmd_words : sched_cmd_words;
  assign cmd_lane_pad = member ? s_gang_cmd_lane_pad : sched_cmd_lane_pad;
  assign meta_valid = member ? s_gang_meta_valid : sched_meta_valid;
  assign meta_first = member ? s_gang_cmd_first : sched_meta_first;
  assign meta_last = member ? s_gang_cmd_last : sched_meta_last;
  assign meta_drop = member ? s_gang_meta_drop : sched_meta_drop;
  assign meta_filler = member ? s_gang_meta_filler : sched_meta_filler;
  assign meta_row = member ? member_row : sched_meta_row;
  assign meta_class = member ? s_gang_cmd_class : sched_meta_class;
  assign meta_pad = cfg_col_gang && cmd_lane_pad[cfg_col_lane];

  // Return a member's egress credits to the leader's scheduler
  // The member's own scheduler is idle and keeps its credits for the time
  // the group is split again.
  assign sched_credit_return = member ? 2'd0 : eg_credit_return;
  assign m_gang_credit_return = member ? eg_credit_return : 2'd0;

  // Column read and egress port
  mcq_colread #(
      .NUM_PORTS(NUM_PORTS)
  ) u_colread (
      .core_clk          (core_clk),
      .core_rst          (core_rst),
      .s_rd_data         (rd_data),
      .s_rd_valid        (rd_valid),
      .s_meta_valid      (meta_valid),
      .s_meta_first      (meta_first),
      .s_meta_last       (meta_last),
      .s_meta_drop       (meta_drop),
      .s_meta_filler     (meta_filler),
      .s_meta_row        (meta_row),
      .s_meta_class      (meta_class),
      .s_meta_pad        (meta_pad),
      .cfg_gang          (cfg_col_gang),
      .cfg_lane          (cfg_col_lane),
      .cfg_stamp_source  (stamp_source_reg),
      .m_gang_poison     (m_gang_poison),
      .s_gang_poison     (s_gang_poison),
      .m_eg_credit_return(eg_credit_return),
      .m_evt_data_corr   (evt_data_corr),
      .m_evt_data_uncorr (evt_data_uncorr),
      .m_evt_packet_out  (m_evt_packet_out),
      .m_evt_out_class   (m_evt_out_class),
      .m_evt_out_bytes   (m_evt_out_bytes),
      .m_evt_out_poisoned(m_evt_out_poisoned),
      .m_evt_res_valid   (m_evt_res_valid),
      .m_evt_res_time    (m_evt_res_time),
      .m_evt_congested   (m_evt_congested),
      .m_age_tick        (age_tick),
      .link_clk          (link_clk),
      .link_rst          (link_rst),
      .link_core_rst     (link_core_rst),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tlast      (m_axis_tlast),
      .m_axis_tuser      (m_axis_tuser)
  );

  // Leave the beat counts above the crosspoint's field unread
  // A count of beats is 1 to 3, and the row bus carries it in a word count.
  wire unused_beats;

  assign unused_beats = &{1'b0, s_row_beats};

  // Register the column events
  // Crosspoint events leave one bit per row, so that two rows reporting in
  // the same cycle are both counted.
  reg [NUM_PORTS-1:0] row_empty_reg;
  reg [NUM_PORTS-1:0] evt_credit_viol_reg;
  reg [NUM_PORTS-1:0] evt_desc_corr_reg;
  reg [NUM_PORTS-1:0] evt_desc_uncorr_reg;
  reg                 evt_data_corr_reg;
  reg                 evt_data_uncorr_reg;

  always @(posedge core_clk) begin
    if (core_rst) begin
      row_empty_reg       <= {NUM_PORTS{1'b0}};
      evt_credit_viol_reg <= {NUM_PORTS{1'b0}};
      evt_desc_corr_reg   <= {NUM_PORTS{1'b0}};
      evt_desc_uncorr_reg <= {NUM_PORTS{1'b0}};
      evt_data_corr_reg   <= 1'b0;
      evt_data_uncorr_reg <= 1'b0;
    end else begin
      row_empty_reg       <= xpoint_empty;
      evt_credit_viol_reg <= evt_credit_viol;
      evt_desc_corr_reg   <= evt_desc_corr;
      evt_desc_uncorr_reg <= evt_desc_uncorr;
      evt_data_corr_reg   <= evt_data_corr;
      evt_data_uncorr_reg <= evt_data_uncorr;
    end
  end

  assign m_row_empty       = row_empty_reg;
  assign m_evt_credit_viol = evt_credit_viol_reg;
  assign m_evt_desc_corr   = evt_desc_corr_reg;
  assign m_evt_desc_uncorr = evt_desc_uncorr_reg;
  assign m_evt_data_corr   = evt_data_corr_reg;
  assign m_evt_data_uncorr = evt_data_uncorr_reg;

  // Report a finished injection
  assign m_inject_done     = |inject_done;
  assign m_set_clear       = set_clear;

endmodule
