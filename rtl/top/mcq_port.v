// Port slice: ingress and credit unit of one row

`include "mcq_defs.vh"

module mcq_port (
    input  wire                                   link_clk,
    input  wire                                   link_rst,
    input  wire                                   link_core_rst,
    input  wire                                   core_clk,
    input  wire                                   core_rst,
    input  wire [                `MCQ_WORD_W-1:0] s_axis_tdata,
    input  wire                                   s_axis_tvalid,
    output wire                                   s_axis_tready,
    input  wire                                   s_axis_tlast,
    input  wire                                   s_axis_tuser,
    input  wire [                `MCQ_MODE_W-1:0] cfg_mode,
    input  wire                                   cfg_epoch,
    input  wire [             `MCQ_NUM_PORTS-1:0] cfg_out_enable,
    input  wire                                   cfg_in_enable,
    output wire                                   m_row_valid,
    output wire                                   m_row_first,
    output wire                                   m_row_last,
    output wire [                `MCQ_CODE_W-1:0] m_row_data,
    output wire [             `MCQ_NUM_PORTS-1:0] m_row_mask,
    output wire [               `MCQ_CLASS_W-1:0] m_row_class,
    output wire [               `MCQ_WORDS_W-1:0] m_row_words,
    output wire [               `MCQ_UNITS_W-1:0] m_row_units,
    output wire                                   m_row_mark,
    output wire                                   m_row_error,
    output wire [               `MCQ_STAMP_W-1:0] m_row_stamp,
    output wire                                   m_evt_protocol,
    output wire                                   m_evt_marked,
    output wire                                   m_evt_link_loss,
    output wire                                   m_evt_length,
    output wire                                   m_evt_packet_in,
    input  wire [             `MCQ_NUM_PORTS-1:0] s_dep_valid,
    input  wire [`MCQ_NUM_PORTS*`MCQ_CLASS_W-1:0] s_dep_class,
    output wire [              `MCQ_CREDIT_W-1:0] m_credit_tdata,
    output wire                                   m_credit_tvalid,
    input  wire                                   m_credit_tready
);

  // Ingress of the row
  mcq_ingress u_ingress (
      .link_clk       (link_clk),
      .link_rst       (link_rst),
      .link_core_rst  (link_core_rst),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .core_clk       (core_clk),
      .core_rst       (core_rst),
      .cfg_mode       (cfg_mode),
      .cfg_out_enable (cfg_out_enable),
      .cfg_in_enable  (cfg_in_enable),
      .m_row_valid    (m_row_valid),
      .m_row_first    (m_row_first),
      .m_row_last     (m_row_last),
      .m_row_data     (m_row_data),
      .m_row_mask     (m_row_mask),
      .m_row_class    (m_row_class),
      .m_row_words    (m_row_words),
      .m_row_units    (m_row_units),
      .m_row_mark     (m_row_mark),
      .m_row_error    (m_row_error),
      .m_row_stamp    (m_row_stamp),
      .m_evt_protocol (m_evt_protocol),
      .m_evt_marked   (m_evt_marked),
      .m_evt_link_loss(m_evt_link_loss),
      .m_evt_length   (m_evt_length),
      .m_evt_packet_in(m_evt_packet_in)
  );

  // Credit unit of the row
  mcq_credit u_credit (
      .core_clk       (core_clk),
      .core_rst       (core_rst),
      .s_dep_valid    (s_dep_valid),
      .s_dep_class    (s_dep_class),
      .cfg_mode       (cfg_mode),
      .cfg_epoch      (cfg_epoch),
      .link_clk       (link_clk),
      .link_rst       (link_rst),
      .link_core_rst  (link_core_rst),
      .m_credit_tdata (m_credit_tdata),
      .m_credit_tvalid(m_credit_tvalid),
      .m_credit_tready(m_credit_tready)
  );

endmodule
