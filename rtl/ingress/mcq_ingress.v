// Ingress port

`include "mcq_defs.vh"

module mcq_ingress (
    input  wire                        link_clk,
    input  wire                        link_rst,
    input  wire                        link_core_rst,
    input  wire [     `MCQ_WORD_W-1:0] s_axis_tdata,
    input  wire                        s_axis_tvalid,
    output wire                        s_axis_tready,
    input  wire                        s_axis_tlast,
    input  wire                        s_axis_tuser,
    input  wire                        core_clk,
    input  wire                        core_rst,
    input  wire [     `MCQ_MODE_W-1:0] cfg_mode,
    input  wire [  `MCQ_NUM_PORTS-1:0] cfg_out_enable,
    input  wire                        cfg_in_enable,
    input  wire                        cfg_row_gang,
    input  wire [                 1:0] cfg_lane,
    input  wire [`MCQ_NUM_PORTS/4-1:0] cfg_gang_active,
    input  wire [`MCQ_NUM_PORTS/4-1:0] cfg_gang_block,
    input  wire [ `MCQ_PLANE_ID_W-1:0] cfg_plane_id,
    input  wire                        cfg_plane_check,
    input  wire                        cfg_stamp_residence,
    input  wire                        ctl_hold,
    output wire                        m_row_valid,
    output wire                        m_row_first,
    output wire                        m_row_last,
    output wire                        m_row_beat_first,
    output wire                        m_row_beat_last,
    output wire [    `MCQ_WORDS_W-1:0] m_row_beats,
    output wire [     `MCQ_CODE_W-1:0] m_row_data,
    output wire [  `MCQ_NUM_PORTS-1:0] m_row_mask,
    output wire [    `MCQ_CLASS_W-1:0] m_row_class,
    output wire [    `MCQ_WORDS_W-1:0] m_row_words,
    output wire [    `MCQ_UNITS_W-1:0] m_row_units,
    output wire                        m_row_mark,
    output wire                        m_row_error,
    output wire [     `MCQ_TIME_W-1:0] m_row_stamp,
    output wire                        m_row_stamped,
    output wire                        m_evt_protocol,
    output wire                        m_evt_marked,
    output wire                        m_evt_link_loss,
    output wire                        m_evt_length,
    output wire                        m_evt_packet_in,
    output wire [    `MCQ_CLASS_W-1:0] m_evt_in_class,
    output wire [      `MCQ_LEN_W-1:0] m_evt_in_bytes,
    output wire                        m_evt_disabled,
    output wire                        m_evt_plane,
    output wire                        m_ingress_idle,
    output wire                        m_gang_ack,
    output wire                        m_gang_ready,
    output wire                        m_gang_seen,
    output wire                        m_gang_start,
    output wire                        m_gang_error,
    output wire                        m_gang_loss,
    output wire                        m_gang_length,
    output wire                        m_gang_enable,
    output wire                        m_gang_drop,
    output wire                        m_gang_mark,
    output wire [  `MCQ_NUM_PORTS-1:0] m_gang_mask,
    output wire [    `MCQ_CLASS_W-1:0] m_gang_class,
    output wire [    `MCQ_WORDS_W-1:0] m_gang_words,
    output wire [    `MCQ_UNITS_W-1:0] m_gang_units,
    output wire [    `MCQ_WORDS_W-1:0] m_gang_beats,
    output wire                        m_gang_stamped,
    input  wire [                 3:0] s_gang_ready,
    input  wire [                 3:0] s_gang_seen,
    input  wire [                 3:0] s_gang_error,
    input  wire [                 3:0] s_gang_loss,
    input  wire [                 3:0] s_gang_length,
    input  wire                        s_gang_start,
    input  wire                        s_gang_enable,
    input  wire                        s_gang_drop,
    input  wire                        s_gang_mark,
    input  wire [  `MCQ_NUM_PORTS-1:0] s_gang_mask,
    input  wire [    `MCQ_CLASS_W-1:0] s_gang_class,
    input  wire [    `MCQ_WORDS_W-1:0] s_gang_words,
    input  wire [    `MCQ_UNITS_W-1:0] s_gang_units,
    input  wire [    `MCQ_WORDS_W-1:0] s_gang_beats,
    input  wire                        s_gang_stamped
);

  localparam NUM_PORTS = `MCQ_NUM_PORTS;

  // Lay out the FIFO entry
  localparam ENTRY_LAST = `MCQ_WORD_W;
  localparam ENTRY_USER = `MCQ_WORD_W + 1;
  localparam ENTRY_KIND_LSB = `MCQ_WORD_W + 2;
  localparam ENTRY_W = ENTRY_KIND_LSB + `MCQ_KIND_W;

  wire                         wr_valid;
  wire [      `MCQ_WORD_W-1:0] wr_data;
  wire                         wr_last;
  wire                         wr_user;
  wire [      `MCQ_KIND_W-1:0] wr_kind;
  wire                         wr_full;
  wire [`MCQ_IN_FIFO_ADDR_W:0] wr_count;
  wire [          ENTRY_W-1:0] wr_entry;
  wire                         rd_ready;
  wire                         rd_empty;
  wire [          ENTRY_W-1:0] rd_entry;
  wire [`MCQ_IN_FIFO_ADDR_W:0] rd_count;

  // The read-side count is not needed
  wire [`MCQ_IN_FIFO_ADDR_W:0] unused_rd_count;

  assign unused_rd_count = rd_count;

  // Frame the link side
  mcq_ingress_link u_link (
      .link_clk     (link_clk),
      .link_rst     (link_rst),
      .link_core_rst(link_core_rst),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .ctl_hold     (ctl_hold),
      .m_fifo_valid (wr_valid),
      .m_fifo_data  (wr_data),
      .m_fifo_last  (wr_last),
      .m_fifo_user  (wr_user),
      .m_fifo_kind  (wr_kind),
      .m_fifo_full  (wr_full),
      .m_fifo_count (wr_count)
  );

  // Cross to the core clock
  // Both pointer halves belong to the core reset, so a link reset alone
  // keeps the words already accepted.
  assign wr_entry = {wr_kind, wr_user, wr_last, wr_data};

  mcq_async_fifo #(
      .WIDTH (ENTRY_W),
      .ADDR_W(`MCQ_IN_FIFO_ADDR_W)
  ) u_fifo (
      .wr_clk  (link_clk),
      .wr_rst  (link_core_rst),
      .wr_en   (wr_valid),
      .wr_data (wr_entry),
      .wr_full (wr_full),
      .wr_count(wr_count),
      .rd_clk  (core_clk),
      .rd_rst  (core_rst),
      .rd_en   (rd_ready),
      .rd_data (rd_entry),
      .rd_empty(rd_empty),
      .rd_count(rd_count)
  );

  // Check and broadcast in the core
  mcq_ingress_core #(
      .NUM_PORTS(NUM_PORTS)
  ) u_core (
      .core_clk           (core_clk),
      .core_rst           (core_rst),
      .cfg_mode           (cfg_mode),
      .cfg_out_enable     (cfg_out_enable),
      .cfg_in_enable      (cfg_in_enable),
      .cfg_row_gang       (cfg_row_gang),
      .cfg_lane           (cfg_lane),
      .cfg_gang_active    (cfg_gang_active),
      .cfg_gang_block     (cfg_gang_block),
      .cfg_plane_id       (cfg_plane_id),
      .cfg_plane_check    (cfg_plane_check),
      .cfg_stamp_residence(cfg_stamp_residence),
      .m_gang_ack         (m_gang_ack),
      .s_fifo_ready       (rd_ready),
      .s_fifo_empty       (rd_empty),
      .s_fifo_data        (rd_entry[`MCQ_WORD_W-1:0]),
      .s_fifo_last        (rd_entry[ENTRY_LAST]),
      .s_fifo_user        (rd_entry[ENTRY_USER]),
      .s_fifo_kind        (rd_entry[ENTRY_KIND_LSB+:`MCQ_KIND_W]),
      .m_row_valid        (m_row_valid),
      .m_row_first        (m_row_first),
      .m_row_last         (m_row_last),
      .m_row_beat_first   (m_row_beat_first),
      .m_row_beat_last    (m_row_beat_last),
      .m_row_beats        (m_row_beats),
      .m_row_data         (m_row_data),
      .m_row_mask         (m_row_mask),
      .m_row_class        (m_row_class),
      .m_row_words        (m_row_words),
      .m_row_units        (m_row_units),
      .m_row_mark         (m_row_mark),
      .m_row_error        (m_row_error),
      .m_row_stamp        (m_row_stamp),
      .m_row_stamped      (m_row_stamped),
      .m_evt_protocol     (m_evt_protocol),
      .m_evt_marked       (m_evt_marked),
      .m_evt_link_loss    (m_evt_link_loss),
      .m_evt_length       (m_evt_length),
      .m_evt_packet_in    (m_evt_packet_in),
      .m_evt_in_class     (m_evt_in_class),
      .m_evt_in_bytes     (m_evt_in_bytes),
      .m_evt_disabled     (m_evt_disabled),
      .m_evt_plane        (m_evt_plane),
      .m_idle             (m_ingress_idle),
      .m_gang_ready       (m_gang_ready),
      .m_gang_seen        (m_gang_seen),
      .m_gang_start       (m_gang_start),
      .m_gang_error       (m_gang_error),
      .m_gang_loss        (m_gang_loss),
      .m_gang_length      (m_gang_length),
      .m_gang_enable      (m_gang_enable),
      .m_gang_drop        (m_gang_drop),
      .m_gang_mark        (m_gang_mark),
      .m_gang_mask        (m_gang_mask),
      .m_gang_class       (m_gang_class),
      .m_gang_words       (m_gang_words),
      .m_gang_units       (m_gang_units),
      .m_gang_beats       (m_gang_beats),
      .m_gang_stamped     (m_gang_stamped),
      .s_gang_ready       (s_gang_ready),
      .s_gang_seen        (s_gang_seen),
      .s_gang_error       (s_gang_error),
      .s_gang_loss        (s_gang_loss),
      .s_gang_length      (s_gang_length),
      .s_gang_start       (s_gang_start),
      .s_gang_enable      (s_gang_enable),
      .s_gang_drop        (s_gang_drop),
      .s_gang_mark        (s_gang_mark),
      .s_gang_mask        (s_gang_mask),
      .s_gang_class       (s_gang_class),
      .s_gang_words       (s_gang_words),
      .s_gang_units       (s_gang_units),
      .s_gang_beats       (s_gang_beats),
      .s_gang_stamped     (s_gang_stamped)
  );

endmodule
