// Crosspoint and column reader harness

`include "mcq_defs.vh"

module mcq_residence (
    input  logic                    core_rst,
    input  logic                    link_rst,
    input  logic                    link_run,
    output logic                    core_clk,
    output logic                    link_clk,
    input  logic                    s_row_valid,
    input  logic                    s_row_first,
    input  logic                    s_row_last,
    input  logic [ `MCQ_CODE_W-1:0] s_row_data,
    input  logic [`MCQ_WORDS_W-1:0] s_row_words,
    input  logic [`MCQ_UNITS_W-1:0] s_row_units,
    input  logic [ `MCQ_TIME_W-1:0] s_row_stamp,
    input  logic                    s_row_stamped,
    input  logic                    s_cmd_valid,
    input  logic                    s_cmd_first,
    input  logic                    s_cmd_last,
    input  logic [`MCQ_WORDS_W-1:0] s_cmd_words,
    output logic                    m_push_valid,
    output logic [             1:0] m_eg_credit_return,
    output logic                    m_evt_res_valid,
    output logic [`MCQ_STAMP_W-1:0] m_evt_res_time,
    output logic [ `MCQ_WORD_W-1:0] m_axis_tdata,
    output logic                    m_axis_tvalid,
    input  logic                    m_axis_tready,
    output logic                    m_axis_tlast,
    output logic                    m_axis_tuser
);

  localparam ROWS = 4;
  localparam RAM_W = `MCQ_RAM_W;

  // Run both clocks inside the model
  // The bench holds a packet for more than 2^24 core cycles, which it can
  // only do in time with no clock edge passing through the simulator
  // interface. The link clock also stops while link_run is low, because an
  // idle egress port has nothing to do in a long hold.
  initial begin
    core_clk = 1'b0;
    forever #1111ps core_clk = ~core_clk;
  end

  initial begin
    link_clk = 1'b0;
    #317ps;
    forever begin
      if (!link_run && !link_clk) begin
        @(posedge link_run);
      end
      #1280ps link_clk = ~link_clk;
    end
  end

  // Register the age tick as the column does
  logic age_tick;
  logic age_tick_reg;

  always_ff @(posedge core_clk) begin
    if (core_rst) begin
      age_tick_reg <= 1'b0;
    end else begin
      age_tick_reg <= age_tick;
    end
  end

  // One crosspoint in row 0 of a one-class column
  logic             rd_valid;
  logic [RAM_W-1:0] rd_data;

  mcq_xpoint u_xpoint (
      .clk                (core_clk),
      .rst                (core_rst),
      .s_row_valid        (s_row_valid),
      .s_row_sel          (1'b1),
      .s_row_first        (s_row_first),
      .s_row_last         (s_row_last),
      .s_row_data         (s_row_data),
      .s_row_class        ({`MCQ_CLASS_W{1'b0}}),
      .s_row_words        (s_row_words),
      .s_row_units        (s_row_units),
      .s_row_mark         (1'b0),
      .s_row_error        (1'b0),
      .s_row_stamp        (s_row_stamp),
      .s_row_stamped      (s_row_stamped),
      .s_row_beat_first   (1'b0),
      .s_row_beat_last    (1'b0),
      .s_row_beats        (2'd0),
      .cfg_mode           (`MCQ_MODE_ONE),
      .cfg_base           ({(`MCQ_CLASSES * `MCQ_XP_ADDR_W) {1'b0}}),
      .cfg_size           ({{(3 * `MCQ_XP_USED_W) {1'b0}}, 8'd128}),
      .cfg_ct_enable      (1'b0),
      .cfg_ct_threshold   ({`MCQ_COL_MODE_THR_W{1'b0}}),
      .cfg_row_gang       (1'b0),
      .cfg_row_lane       (2'd0),
      .cfg_col_gang       (1'b0),
      .cfg_col_lane       (2'd0),
      .s_apply            (1'b0),
      .s_drain_discard    (1'b0),
      .s_hol_tick         (1'b0),
      .s_age_tick         (age_tick_reg),
      .cfg_hol_timeout    ({`MCQ_TIMEOUT_W{1'b0}}),
      .cfg_mark_enable    (1'b0),
      .cfg_mark_threshold ({`MCQ_MARK_THRS_W{1'b0}}),
      .s_inject_arm       (1'b0),
      .s_inject_target    (2'd0),
      .s_inject_lane      (2'd0),
      .s_inject_double    (1'b0),
      .s_inject_generation(1'b0),
      .s_cmd_valid        (s_cmd_valid),
      .s_cmd_op           (`MCQ_OP_READ),
      .s_cmd_class        ({`MCQ_CLASS_W{1'b0}}),
      .s_cmd_first        (s_cmd_first),
      .s_cmd_last         (s_cmd_last),
      .s_cmd_words        (s_cmd_words),
      .s_cmd_free         (s_cmd_valid && s_cmd_last),
      .s_set_clear        (1'b0),
      .m_push_valid       (m_push_valid),
      .m_push_class       (),
      .m_push_tag         (),
      .m_push_words       (),
      .m_push_units       (),
      .m_push_mark        (),
      .m_push_errored     (),
      .m_push_complete    (),
      .m_prog_open_valid  (),
      .m_prog_open_tag    (),
      .m_prog_open_words  (),
      .m_prog_done_tag    (),
      .m_prog_done_words  (),
      .m_rd_valid         (rd_valid),
      .m_rd_data          (rd_data),
      .m_dep_valid        (),
      .m_dep_class        (),
      .m_tmo_valid        (),
      .m_tmo_tag          (),
      .m_inject_done      (),
      .m_evt_credit_viol  (),
      .m_evt_desc_corr    (),
      .m_evt_desc_uncorr  (),
      .m_set_clear        (),
      .m_empty            ()
  );

  // Column reader of a 4-port column with the other rows idle
  mcq_colread #(
      .NUM_PORTS(ROWS)
  ) u_colread (
      .core_clk          (core_clk),
      .core_rst          (core_rst),
      .s_rd_data         ({{((ROWS - 1) * RAM_W) {1'b0}}, rd_data}),
      .s_rd_valid        ({{(ROWS - 1) {1'b0}}, rd_valid}),
      .s_meta_valid      (s_cmd_valid),
      .s_meta_first      (s_cmd_first),
      .s_meta_last       (s_cmd_last),
      .s_meta_drop       (1'b0),
      .s_meta_filler     (1'b0),
      .s_meta_row        (2'd0),
      .s_meta_class      ({`MCQ_CLASS_W{1'b0}}),
      .s_meta_pad        (1'b0),
      .cfg_gang          (1'b0),
      .cfg_lane          (2'd0),
      .cfg_stamp_source  (1'b0),
      .m_gang_poison     (),
      .s_gang_poison     (3'd0),
      .m_eg_credit_return(m_eg_credit_return),
      .m_evt_data_corr   (),
      .m_evt_data_uncorr (),
      .m_evt_packet_out  (),
      .m_evt_out_class   (),
      .m_evt_out_bytes   (),
      .m_evt_out_poisoned(),
      .m_evt_res_valid   (m_evt_res_valid),
      .m_evt_res_time    (m_evt_res_time),
      .m_evt_congested   (),
      .m_age_tick        (age_tick),
      .link_clk          (link_clk),
      .link_rst          (link_rst),
      .link_core_rst     (link_rst),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tlast      (m_axis_tlast),
      .m_axis_tuser      (m_axis_tuser)
  );

endmodule
