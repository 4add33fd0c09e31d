// Ingress core row bus view

`include "mcq_defs.vh"

module mcq_ingress_core_view #(
    parameter NUM_PORTS = 32
) (
    input  wire                    core_clk,
    input  wire                    core_rst,
    input  wire [ `MCQ_MODE_W-1:0] cfg_mode,
    input  wire [   NUM_PORTS-1:0] cfg_out_enable,
    input  wire                    cfg_in_enable,
    input  wire                    cfg_stamp_residence,
    output wire                    s_fifo_ready,
    input  wire                    s_fifo_empty,
    input  wire [ `MCQ_WORD_W-1:0] s_fifo_data,
    input  wire                    s_fifo_last,
    input  wire                    s_fifo_user,
    input  wire [ `MCQ_KIND_W-1:0] s_fifo_kind,
    output wire                    m_row_valid,
    output wire                    m_row_first,
    output wire                    m_row_last,
    output wire [ `MCQ_CODE_W-1:0] m_row_data,
    output wire [   NUM_PORTS-1:0] m_row_mask,
    output wire [`MCQ_CLASS_W-1:0] m_row_class,
    output wire [`MCQ_WORDS_W-1:0] m_row_words,
    output wire [`MCQ_UNITS_W-1:0] m_row_units,
    output wire                    m_row_mark,
    output wire                    m_row_error,
    output wire [ `MCQ_TIME_W-1:0] m_row_stamp,
    output wire                    m_row_stamped,
    output wire                    m_evt_protocol,
    output wire                    m_evt_marked,
    output wire                    m_evt_link_loss,
    output wire                    m_evt_length,
    output wire                    m_evt_packet_in,
    output wire [`MCQ_CLASS_W-1:0] m_evt_in_class,
    output wire [  `MCQ_LEN_W-1:0] m_evt_in_bytes,
    output wire                    m_evt_disabled,
    output wire                    m_idle,
    output wire                    m_gang_ack
);

  wire                    row_valid;
  wire                    row_first;
  wire                    row_last;
  wire [ `MCQ_CODE_W-1:0] row_data;
  wire [   NUM_PORTS-1:0] row_mask;
  wire [`MCQ_CLASS_W-1:0] row_class;
  wire [`MCQ_WORDS_W-1:0] row_words;
  wire [`MCQ_UNITS_W-1:0] row_units;
  wire                    row_mark;
  wire                    row_error;
  wire [ `MCQ_TIME_W-1:0] row_stamp;
  wire                    row_stamped;
  wire                    gang_ack;

  mcq_ingress_core #(
      .NUM_PORTS(NUM_PORTS)
  ) u_core (
      .core_clk       (core_clk),
      .core_rst       (core_rst),
      .cfg_mode       (cfg_mode),
      .cfg_out_enable (cfg_out_enable),
      .cfg_in_enable  (cfg_in_enable),
      .cfg_row_gang   (1'b0),
      .cfg_lane       (2'd0),
      .cfg_gang_active({(NUM_PORTS / 4) {1'b0}}),
      .cfg_gang_block ({(NUM_PORTS / 4) {1'b0}}),
      .cfg_plane_id   ({`MCQ_PLANE_ID_W{1'b0}}),
      .cfg_plane_check(1'b0),
      .cfg_stamp_residence(cfg_stamp_residence),
      .m_gang_ack     (gang_ack),
      .s_fifo_ready   (s_fifo_ready),
      .s_fifo_empty   (s_fifo_empty),
      .s_fifo_data    (s_fifo_data),
      .s_fifo_last    (s_fifo_last),
      .s_fifo_user    (s_fifo_user),
      .s_fifo_kind    (s_fifo_kind),
      .m_row_valid    (row_valid),
      .m_row_first    (row_first),
      .m_row_last     (row_last),
      .m_row_beat_first(),
      .m_row_beat_last(),
      .m_row_beats    (),
      .m_row_data     (row_data),
      .m_row_mask     (row_mask),
      .m_row_class    (row_class),
      .m_row_words    (row_words),
      .m_row_units    (row_units),
      .m_row_mark     (row_mark),
      .m_row_error    (row_error),
      .m_row_stamp    (row_stamp),
      .m_row_stamped  (row_stamped),
      .m_evt_protocol (m_evt_protocol),
      .m_evt_marked   (m_evt_marked),
      .m_evt_link_loss(m_evt_link_loss),
      .m_evt_length   (m_evt_length),
      .m_evt_packet_in(m_evt_packet_in),
      .m_evt_in_class (m_evt_in_class),
      .m_evt_in_bytes (m_evt_in_bytes),
      .m_evt_disabled (m_evt_disabled),
      .m_evt_plane    (),
      .m_idle         (m_idle),
      .m_gang_ready   (),
      .m_gang_seen    (),
      .m_gang_start   (),
      .m_gang_error   (),
      .m_gang_loss    (),
      .m_gang_length  (),
      .m_gang_enable  (),
      .m_gang_drop    (),
      .m_gang_mark    (),
      .m_gang_mask    (),
      .m_gang_class   (),
      .m_gang_words   (),
      .m_gang_units   (),
      .m_gang_beats   (),
      .m_gang_stamped (),
      .s_gang_ready   (4'd0),
      .s_gang_seen    (4'd0),
      .s_gang_error   (4'd0),
      .s_gang_loss    (4'd0),
      .s_gang_length  (4'd0),
      .s_gang_start   (1'b0),
      .s_gang_enable  (1'b0),
      .s_gang_drop    (1'b0),
      .s_gang_mark    (1'b0),
      .s_gang_mask    ({NUM_PORTS{1'b0}}),
      .s_gang_class   ({`MCQ_CLASS_W{1'b0}}),
      .s_gang_words   ({`MCQ_WORDS_W{1'b0}}),
      .s_gang_units   ({`MCQ_UNITS_W{1'b0}}),
      .s_gang_beats   ({`MCQ_WORDS_W{1'b0}}),
      .s_gang_stamped (1'b0)
  );

  // Show the written fields only for a word that selects a crosspoint
  // A crosspoint takes the data, class, words, units, mark and stamps of a row
  // word only when its select bit is set, while the framing bits and the
  // error also count on a word that selects no crosspoint.
  wire row_write;

  assign row_write = row_valid && |row_mask;

  // Show row fields only with valid
  // The ganging inputs are tied to port mode, in which the mutant's line sits,
  // and the beat fields, which only a gang column reads, are left out.
  assign m_row_valid = row_valid;
  assign m_row_first = row_valid && row_first;
  assign m_row_last  = row_valid && row_last;
  assign m_row_data  = row_data & {`MCQ_CODE_W{row_write}};
  assign m_row_mask  = row_mask & {NUM_PORTS{row_valid}};
  assign m_row_class = row_class & {`MCQ_CLASS_W{row_write}};
  assign m_row_words = row_words & {`MCQ_WORDS_W{row_write}};
  assign m_row_units = row_units & {`MCQ_UNITS_W{row_write}};
  assign m_row_mark  = row_write && row_mark;
  assign m_row_error = row_valid && row_error;
  assign m_row_stamp = row_stamp & {`MCQ_TIME_W{row_write}};
  assign m_row_stamped = row_write && row_stamped;

  // Show the gang acknowledge from the second cycle after reset
  // mcq_contain reads it only while a gang change is pending, and a change
  // needs a GLOBAL_COMMIT write, which cannot complete in the first cycle
  // after a core reset.
  reg started_reg;

  always @(posedge core_clk) begin
    if (core_rst) begin
      started_reg <= 1'b0;
    end else begin
      started_reg <= 1'b1;
    end
  end

  assign m_gang_ack = started_reg && gang_ack;

endmodule
