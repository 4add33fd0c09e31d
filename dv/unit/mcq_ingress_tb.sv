// Ingress harness of one lane group

`include "mcq_defs.vh"

module mcq_ingress_tb (
    input  logic                     core_clk,
    input  logic                     core_rst_n,
    input  logic                     link_clk,
    input  logic                     link_rst_n,
    input  logic [4*`MCQ_WORD_W-1:0] s_axis_tdata,
    input  logic [              3:0] s_axis_tvalid,
    output logic [              3:0] s_axis_tready,
    input  logic [              3:0] s_axis_tlast,
    input  logic [              3:0] s_axis_tuser,
    input  logic                     cfg_row_gang,
    input  logic [  `MCQ_MODE_W-1:0] cfg_mode,
    input  logic [              3:0] cfg_in_enable,
    input  logic [              3:0] cfg_stamp_residence,
    output logic                     core_rst,
    output logic [              3:0] m_row_valid,
    output logic [              3:0] m_row_first,
    output logic [              3:0] m_row_last,
    output logic [4*`MCQ_CODE_W-1:0] m_row_data,
    output logic [4*`MCQ_TIME_W-1:0] m_row_stamp,
    output logic [              3:0] m_row_stamped,
    output logic [              3:0] m_row_error,
    output logic [              3:0] m_evt_protocol
);

  localparam int LANES = 4;
  localparam int NUM_PORTS = `MCQ_NUM_PORTS;
  localparam int GROUPS = NUM_PORTS / LANES;

  // Resets as the top derives them
  logic link_core_rst;
  logic link_rst;

  /* verilator lint_off PINCONNECTEMPTY */
  mcq_reset u_reset (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .link_clk     (link_clk),
      .link_rst_n   (link_rst_n),
      .core_rst     (core_rst),
      .link_core_rst(link_core_rst),
      .link_rst     (link_rst),
      .core_link_rst()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Gang buses of the group
  logic [LANES-1:0] lane_ready;
  logic [LANES-1:0] lane_seen;
  logic [LANES-1:0] lane_error;
  logic [LANES-1:0] lane_loss;
  logic [LANES-1:0] lane_length;

  // Only the leader's copies of the broadcasts are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] lead_start;
  logic [LANES-1:0] lead_enable;
  logic [LANES-1:0] lead_drop;
  logic [LANES-1:0] lead_mark;
  logic [LANES-1:0] lead_stamped;
  logic [LANES*NUM_PORTS-1:0] lead_mask;
  logic [LANES*`MCQ_CLASS_W-1:0] lead_class;
  logic [LANES*`MCQ_WORDS_W-1:0] lead_words;
  logic [LANES*`MCQ_UNITS_W-1:0] lead_units;
  logic [LANES*`MCQ_WORDS_W-1:0] lead_beats;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      /* verilator lint_off PINCONNECTEMPTY */
      mcq_ingress u_ingress (
          .link_clk           (link_clk),
          .link_rst           (link_rst),
          .link_core_rst      (link_core_rst),
          .s_axis_tdata       (s_axis_tdata[lane*`MCQ_WORD_W+:`MCQ_WORD_W]),
          .s_axis_tvalid      (s_axis_tvalid[lane]),
          .s_axis_tready      (s_axis_tready[lane]),
          .s_axis_tlast       (s_axis_tlast[lane]),
          .s_axis_tuser       (s_axis_tuser[lane]),
          .core_clk           (core_clk),
          .core_rst           (core_rst),
          .cfg_mode           (cfg_mode),
          .cfg_out_enable     ({NUM_PORTS{1'b1}}),
          .cfg_in_enable      (cfg_in_enable[lane]),
          .cfg_row_gang       (cfg_row_gang),
          .cfg_lane           (2'(lane)),
          .cfg_gang_active    ({{(GROUPS - 1) {1'b0}}, cfg_row_gang}),
          .cfg_gang_block     ({GROUPS{1'b0}}),
          .cfg_plane_id       ({`MCQ_PLANE_ID_W{1'b0}}),
          .cfg_plane_check    (1'b0),
          .cfg_stamp_residence(cfg_stamp_residence[lane]),
          .ctl_hold           (1'b0),
          .m_row_valid        (m_row_valid[lane]),
          .m_row_first        (m_row_first[lane]),
          .m_row_last         (m_row_last[lane]),
          .m_row_beat_first   (),
          .m_row_beat_last    (),
          .m_row_beats        (),
          .m_row_data         (m_row_data[lane*`MCQ_CODE_W+:`MCQ_CODE_W]),
          .m_row_mask         (),
          .m_row_class        (),
          .m_row_words        (),
          .m_row_units        (),
          .m_row_mark         (),
          .m_row_error        (m_row_error[lane]),
          .m_row_stamp        (m_row_stamp[lane*`MCQ_TIME_W+:`MCQ_TIME_W]),
          .m_row_stamped      (m_row_stamped[lane]),
          .m_evt_protocol     (m_evt_protocol[lane]),
          .m_evt_marked       (),
          .m_evt_link_loss    (),
          .m_evt_length       (),
          .m_evt_packet_in    (),
          .m_evt_in_class     (),
          .m_evt_in_bytes     (),
          .m_evt_disabled     (),
          .m_evt_plane        (),
          .m_ingress_idle     (),
          .m_gang_ack         (),
          .m_gang_ready       (lane_ready[lane]),
          .m_gang_seen        (lane_seen[lane]),
          .m_gang_start       (lead_start[lane]),
          .m_gang_error       (lane_error[lane]),
          .m_gang_loss        (lane_loss[lane]),
          .m_gang_length      (lane_length[lane]),
          .m_gang_enable      (lead_enable[lane]),
          .m_gang_drop        (lead_drop[lane]),
          .m_gang_mark        (lead_mark[lane]),
          .m_gang_mask        (lead_mask[lane*NUM_PORTS+:NUM_PORTS]),
          .m_gang_class       (lead_class[lane*`MCQ_CLASS_W+:`MCQ_CLASS_W]),
          .m_gang_words       (lead_words[lane*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .m_gang_units       (lead_units[lane*`MCQ_UNITS_W+:`MCQ_UNITS_W]),
          .m_gang_beats       (lead_beats[lane*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .m_gang_stamped     (lead_stamped[lane]),
          .s_gang_ready       (lane_ready),
          .s_gang_seen        (lane_seen),
          .s_gang_error       (lane_error),
          .s_gang_loss        (lane_loss),
          .s_gang_length      (lane_length),
          .s_gang_start       (lead_start[0]),
          .s_gang_enable      (lead_enable[0]),
          .s_gang_drop        (lead_drop[0]),
          .s_gang_mark        (lead_mark[0]),
          .s_gang_mask        (lead_mask[0+:NUM_PORTS]),
          .s_gang_class       (lead_class[0+:`MCQ_CLASS_W]),
          .s_gang_words       (lead_words[0+:`MCQ_WORDS_W]),
          .s_gang_units       (lead_units[0+:`MCQ_UNITS_W]),
          .s_gang_beats       (lead_beats[0+:`MCQ_WORDS_W]),
          .s_gang_stamped     (lead_stamped[0])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

endmodule
