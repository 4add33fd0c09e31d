// Memmingen-CICQ switch top

`include "mcq_defs.vh"

module mcq_top (
    input  wire                                    core_clk,
    input  wire                                    core_rst_n,
    input  wire                                    link_clk,
    input  wire                                    link_rst_n,
    input  wire [  `MCQ_NUM_PORTS*`MCQ_WORD_W-1:0] s_axis_tdata,
    input  wire [              `MCQ_NUM_PORTS-1:0] s_axis_tvalid,
    output wire [              `MCQ_NUM_PORTS-1:0] s_axis_tready,
    input  wire [              `MCQ_NUM_PORTS-1:0] s_axis_tlast,
    input  wire [              `MCQ_NUM_PORTS-1:0] s_axis_tuser,
    output wire [  `MCQ_NUM_PORTS*`MCQ_WORD_W-1:0] m_axis_tdata,
    output wire [              `MCQ_NUM_PORTS-1:0] m_axis_tvalid,
    input  wire [              `MCQ_NUM_PORTS-1:0] m_axis_tready,
    output wire [              `MCQ_NUM_PORTS-1:0] m_axis_tlast,
    output wire [              `MCQ_NUM_PORTS-1:0] m_axis_tuser,
    output wire [`MCQ_NUM_PORTS*`MCQ_CREDIT_W-1:0] m_credit_tdata,
    output wire [              `MCQ_NUM_PORTS-1:0] m_credit_tvalid,
    input  wire [              `MCQ_NUM_PORTS-1:0] m_credit_tready,
    input  wire [             `MCQ_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                                    s_apb_psel,
    input  wire                                    s_apb_penable,
    input  wire                                    s_apb_pwrite,
    input  wire [             `MCQ_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [           `MCQ_APB_DATA_W/8-1:0] s_apb_pstrb,
    input  wire [                             2:0] s_apb_pprot,
    output wire [             `MCQ_APB_DATA_W-1:0] s_apb_prdata,
    output wire                                    s_apb_pready,
    output wire                                    s_apb_pslverr,
    output wire                                    irq
);

  localparam NUM_PORTS = `MCQ_NUM_PORTS;

  localparam BASE_W = `MCQ_CLASSES * `MCQ_XP_ADDR_W;
  localparam SIZE_W = `MCQ_CLASSES * `MCQ_XP_USED_W;
  localparam QUANTA_W = `MCQ_CLASSES * `MCQ_QUANTUM_W;
  localparam THR_W = `MCQ_COL_MODE_THR_W;

  // Resets
  wire core_rst;
  wire link_core_rst;
  wire link_rst;

  mcq_reset u_reset (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .link_clk     (link_clk),
      .link_rst_n   (link_rst_n),
      .core_rst     (core_rst),
      .link_core_rst(link_core_rst),
      .link_rst     (link_rst)
  );

  // Configuration
  wire [                       NUM_PORTS-1:0] cfg_in_enable;
  wire [                       NUM_PORTS-1:0] cfg_out_enable;
  wire [           NUM_PORTS*`MCQ_MODE_W-1:0] cfg_row_mode;
  wire [                NUM_PORTS*BASE_W-1:0] cfg_row_base;
  wire [                NUM_PORTS*SIZE_W-1:0] cfg_row_size;
  wire [                       NUM_PORTS-1:0] cfg_row_epoch;
  wire [                       NUM_PORTS-1:0] cfg_col_ct_enable;
  wire [                 NUM_PORTS*THR_W-1:0] cfg_col_ct_threshold;
  wire [              NUM_PORTS*QUANTA_W-1:0] cfg_col_quanta;

  // Row drain and containment
  wire [                  `MCQ_TIMEOUT_W-1:0] cfg_hol_timeout;
  wire [                       NUM_PORTS-1:0] cfg_row_apply;
  wire                                        ctl_drain_go;
  wire [              `MCQ_DRAIN_INDEX_W-1:0] ctl_drain_row;
  wire                                        ctl_drain_discard;
  wire                                        ctl_drain_resume;
  wire [                       NUM_PORTS-1:0] ctl_row_apply;
  wire [                       NUM_PORTS-1:0] ctl_row_hold;
  wire [                       NUM_PORTS-1:0] ctl_row_discard;
  wire                                        ctl_hol_tick;
  wire [                       NUM_PORTS-1:0] drain_status;
  wire [                       NUM_PORTS-1:0] ingress_idle;
  wire [                       NUM_PORTS-1:0] dep_idle;
  wire [             NUM_PORTS*NUM_PORTS-1:0] column_empty;

  // The statistics and the drop events have no consumer until the
  // statistics unit is built.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                       NUM_PORTS-1:0] evt_drain_done;
  wire [                       NUM_PORTS-1:0] evt_disabled;
  wire [          NUM_PORTS*`MCQ_CLASS_W-1:0] evt_in_class;
  wire [            NUM_PORTS*`MCQ_LEN_W-1:0] evt_in_bytes;
  wire [                       NUM_PORTS-1:0] evt_marked;
  wire [                       NUM_PORTS-1:0] evt_length;
  wire [                       NUM_PORTS-1:0] evt_packet_in;
  wire [                       NUM_PORTS-1:0] evt_discard;
  wire [                       NUM_PORTS-1:0] evt_packet_out;
  /* verilator lint_on UNUSEDSIGNAL */

  // Events for the interrupt status
  wire [                       NUM_PORTS-1:0] evt_protocol;
  wire [                       NUM_PORTS-1:0] evt_link_loss;
  wire [                       NUM_PORTS-1:0] evt_credit_viol;
  wire [                       NUM_PORTS-1:0] evt_desc_corr;
  wire [                       NUM_PORTS-1:0] evt_desc_uncorr;
  wire [                       NUM_PORTS-1:0] evt_data_corr;
  wire [                       NUM_PORTS-1:0] evt_data_uncorr;

  // Row buses, row r at [r*W +: W]
  wire [                       NUM_PORTS-1:0] row_valid;
  wire [                       NUM_PORTS-1:0] row_first;
  wire [                       NUM_PORTS-1:0] row_last;
  wire [           NUM_PORTS*`MCQ_CODE_W-1:0] row_data;
  wire [             NUM_PORTS*NUM_PORTS-1:0] row_mask;
  wire [          NUM_PORTS*`MCQ_CLASS_W-1:0] row_class;
  wire [          NUM_PORTS*`MCQ_WORDS_W-1:0] row_words;
  wire [          NUM_PORTS*`MCQ_UNITS_W-1:0] row_units;
  wire [                       NUM_PORTS-1:0] row_mark;
  wire [                       NUM_PORTS-1:0] row_error;
  wire [          NUM_PORTS*`MCQ_STAMP_W-1:0] row_stamp;

  // Column selects (column c at [c*N +: N]) and departures
  wire [             NUM_PORTS*NUM_PORTS-1:0] column_sel;
  wire [             NUM_PORTS*NUM_PORTS-1:0] column_dep_valid;
  wire [NUM_PORTS*NUM_PORTS*`MCQ_CLASS_W-1:0] column_dep_class;
  wire [             NUM_PORTS*NUM_PORTS-1:0] credit_dep_valid;
  wire [NUM_PORTS*NUM_PORTS*`MCQ_CLASS_W-1:0] credit_dep_class;

  mcq_cfg #(
      .NUM_PORTS(NUM_PORTS)
  ) u_cfg (
      .clk                 (core_clk),
      .rst                 (core_rst),
      .s_apb_paddr         (s_apb_paddr),
      .s_apb_psel          (s_apb_psel),
      .s_apb_penable       (s_apb_penable),
      .s_apb_pwrite        (s_apb_pwrite),
      .s_apb_pwdata        (s_apb_pwdata),
      .s_apb_pstrb         (s_apb_pstrb),
      .s_apb_pprot         (s_apb_pprot),
      .s_apb_prdata        (s_apb_prdata),
      .s_apb_pready        (s_apb_pready),
      .s_apb_pslverr       (s_apb_pslverr),
      .cfg_in_enable       (cfg_in_enable),
      .cfg_out_enable      (cfg_out_enable),
      .cfg_hol_timeout     (cfg_hol_timeout),
      .cfg_row_mode        (cfg_row_mode),
      .cfg_row_base        (cfg_row_base),
      .cfg_row_size        (cfg_row_size),
      .cfg_row_epoch       (cfg_row_epoch),
      .cfg_row_apply       (cfg_row_apply),
      .ctl_drain_go        (ctl_drain_go),
      .ctl_drain_row       (ctl_drain_row),
      .ctl_drain_discard   (ctl_drain_discard),
      .ctl_drain_resume    (ctl_drain_resume),
      .ctl_row_apply       (ctl_row_apply),
      .s_drain_status      (drain_status),
      .cfg_col_ct_enable   (cfg_col_ct_enable),
      .cfg_col_ct_threshold(cfg_col_ct_threshold),
      .cfg_col_quanta      (cfg_col_quanta),
      .s_evt_protocol      (evt_protocol),
      .s_evt_link_loss     (evt_link_loss),
      .s_evt_credit_viol   (evt_credit_viol),
      .s_evt_desc_corr     (evt_desc_corr),
      .s_evt_desc_uncorr   (evt_desc_uncorr),
      .s_evt_data_corr     (evt_data_corr),
      .s_evt_data_uncorr   (evt_data_uncorr),
      .irq                 (irq)
  );

  // Row drains and the head-of-line tick
  mcq_contain #(
      .NUM_PORTS(NUM_PORTS)
  ) u_contain (
      .clk            (core_clk),
      .rst            (core_rst),
      .s_drain_go     (ctl_drain_go),
      .s_drain_row    (ctl_drain_row),
      .s_drain_discard(ctl_drain_discard),
      .s_drain_resume (ctl_drain_resume),
      .s_ingress_idle (ingress_idle),
      .s_dep_idle     (dep_idle),
      .s_column_empty (column_empty),
      .ctl_row_hold   (ctl_row_hold),
      .ctl_row_discard(ctl_row_discard),
      .ctl_row_apply  (ctl_row_apply),
      .m_drain_status (drain_status),
      .evt_drain_done (evt_drain_done),
      .ctl_hol_tick   (ctl_hol_tick)
  );

  // Hold the handshakes while a reset pin is low
  // The synchronized resets reach the port registers a few cycles after the
  // pins, and the registers are unknown until then at power-up. Gating with
  // the pins keeps every port quiet from the first cycle of either reset.
  // Both halves of each handshake are gated, so the logic inside never
  // takes a word as moved that the port did not show.
  wire                 ports_live;
  wire [NUM_PORTS-1:0] port_tvalid;
  wire [NUM_PORTS-1:0] port_tready;
  wire [NUM_PORTS-1:0] port_credit_tvalid;
  wire [NUM_PORTS-1:0] port_credit_tready;
  wire [NUM_PORTS-1:0] column_tvalid;
  wire [NUM_PORTS-1:0] column_tready;

  assign ports_live = core_rst_n && link_rst_n;
  assign port_tvalid = s_axis_tvalid & {NUM_PORTS{ports_live}};
  assign s_axis_tready = port_tready & {NUM_PORTS{ports_live}};
  assign m_credit_tvalid = port_credit_tvalid & {NUM_PORTS{ports_live}};
  assign port_credit_tready = m_credit_tready & {NUM_PORTS{ports_live}};
  assign m_axis_tvalid = column_tvalid & {NUM_PORTS{ports_live}};
  assign column_tready = m_axis_tready & {NUM_PORTS{ports_live}};

  genvar port;
  genvar other;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port

      // Place the ingress and credit unit of row port
      mcq_port u_port (
          .link_clk       (link_clk),
          .link_rst       (link_rst),
          .link_core_rst  (link_core_rst),
          .core_clk       (core_clk),
          .core_rst       (core_rst),
          .s_axis_tdata   (s_axis_tdata[port*`MCQ_WORD_W+:`MCQ_WORD_W]),
          .s_axis_tvalid  (port_tvalid[port]),
          .s_axis_tready  (port_tready[port]),
          .s_axis_tlast   (s_axis_tlast[port]),
          .s_axis_tuser   (s_axis_tuser[port]),
          .cfg_mode       (cfg_row_mode[port*`MCQ_MODE_W+:`MCQ_MODE_W]),
          .cfg_epoch      (cfg_row_epoch[port]),
          .cfg_out_enable (cfg_out_enable),
          .cfg_in_enable  (cfg_in_enable[port]),
          .ctl_hold       (ctl_row_hold[port]),
          .m_ingress_idle (ingress_idle[port]),
          .m_dep_idle     (dep_idle[port]),
          .m_row_valid    (row_valid[port]),
          .m_row_first    (row_first[port]),
          .m_row_last     (row_last[port]),
          .m_row_data     (row_data[port*`MCQ_CODE_W+:`MCQ_CODE_W]),
          .m_row_mask     (row_mask[port*NUM_PORTS+:NUM_PORTS]),
          .m_row_class    (row_class[port*`MCQ_CLASS_W+:`MCQ_CLASS_W]),
          .m_row_words    (row_words[port*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .m_row_units    (row_units[port*`MCQ_UNITS_W+:`MCQ_UNITS_W]),
          .m_row_mark     (row_mark[port]),
          .m_row_error    (row_error[port]),
          .m_row_stamp    (row_stamp[port*`MCQ_STAMP_W+:`MCQ_STAMP_W]),
          .m_evt_protocol (evt_protocol[port]),
          .m_evt_marked   (evt_marked[port]),
          .m_evt_link_loss(evt_link_loss[port]),
          .m_evt_length   (evt_length[port]),
          .m_evt_packet_in(evt_packet_in[port]),
          .m_evt_in_class (evt_in_class[port*`MCQ_CLASS_W+:`MCQ_CLASS_W]),
          .m_evt_in_bytes (evt_in_bytes[port*`MCQ_LEN_W+:`MCQ_LEN_W]),
          .m_evt_disabled (evt_disabled[port]),
          .s_dep_valid    (credit_dep_valid[port*NUM_PORTS+:NUM_PORTS]),
          .s_dep_class    (credit_dep_class[port*NUM_PORTS*`MCQ_CLASS_W+:NUM_PORTS*`MCQ_CLASS_W]),
          .m_credit_tdata (m_credit_tdata[port*`MCQ_CREDIT_W+:`MCQ_CREDIT_W]),
          .m_credit_tvalid(port_credit_tvalid[port]),
          .m_credit_tready(port_credit_tready[port])
      );

      // Transpose the mask bits and the departures
      // Row r's mask bit c selects crosspoint (r,c), and crosspoint (r,c)
      // returns its departures to the credit unit of row r as column c.
      for (other = 0; other < NUM_PORTS; other = other + 1) begin : g_other
        assign column_sel[port*NUM_PORTS+other] = row_mask[other*NUM_PORTS+port];
        assign credit_dep_valid[port*NUM_PORTS+other] = column_dep_valid[other*NUM_PORTS+port];
        assign credit_dep_class[(port*NUM_PORTS+other)*`MCQ_CLASS_W+:`MCQ_CLASS_W] =
            column_dep_class[(other*NUM_PORTS+port)*`MCQ_CLASS_W+:`MCQ_CLASS_W];
      end

      // Column outputs that no unit reads yet
      /* verilator lint_off UNUSEDSIGNAL */
      wire                    column_inject_done;
      wire [ `MCQ_DISC_W-1:0] column_discard_reason;
      wire [`MCQ_CLASS_W-1:0] column_out_class;
      wire [  `MCQ_LEN_W-1:0] column_out_bytes;
      wire                    column_out_poisoned;
      wire                    column_res_valid;
      wire [`MCQ_STAMP_W-1:0] column_res_time;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [   NUM_PORTS-1:0] column_credit_viol;
      wire [   NUM_PORTS-1:0] column_desc_corr;
      wire [   NUM_PORTS-1:0] column_desc_uncorr;

      assign evt_credit_viol[port] = |column_credit_viol;
      assign evt_desc_corr[port]   = |column_desc_corr;
      assign evt_desc_uncorr[port] = |column_desc_uncorr;

      // Place the column of output port
      mcq_column u_column (
          .core_clk(core_clk),
          .core_rst(core_rst),
          .link_clk(link_clk),
          .link_rst(link_rst),
          .link_core_rst(link_core_rst),
          .s_row_valid(row_valid),
          .s_row_sel(column_sel[port*NUM_PORTS+:NUM_PORTS]),
          .s_row_first(row_first),
          .s_row_last(row_last),
          .s_row_data(row_data),
          .s_row_class(row_class),
          .s_row_words(row_words),
          .s_row_units(row_units),
          .s_row_mark(row_mark),
          .s_row_error(row_error),
          .s_row_stamp(row_stamp),
          .cfg_row_mode(cfg_row_mode),
          .cfg_row_base(cfg_row_base),
          .cfg_row_size(cfg_row_size),
          .cfg_ct_enable(cfg_col_ct_enable[port]),
          .cfg_ct_threshold(cfg_col_ct_threshold[port*THR_W+:THR_W]),
          .cfg_quanta(cfg_col_quanta[port*QUANTA_W+:QUANTA_W]),
          .cfg_out_enable(cfg_out_enable[port]),
          .cfg_row_apply(cfg_row_apply),
          .ctl_row_discard(ctl_row_discard),
          .ctl_hol_tick(ctl_hol_tick),
          .cfg_hol_timeout(cfg_hol_timeout),
          .cfg_inject_arm(1'b0),
          .cfg_inject_row({`MCQ_INJECT_INDEX_W{1'b0}}),
          .cfg_inject_target(2'd0),
          .cfg_inject_lane(2'd0),
          .cfg_inject_double(1'b0),
          .m_inject_done(column_inject_done),
          .m_row_empty(column_empty[port*NUM_PORTS+:NUM_PORTS]),
          .m_dep_valid(column_dep_valid[port*NUM_PORTS+:NUM_PORTS]),
          .m_dep_class(column_dep_class[port*NUM_PORTS*`MCQ_CLASS_W+:NUM_PORTS*`MCQ_CLASS_W]),
          .m_evt_credit_viol(column_credit_viol),
          .m_evt_desc_corr(column_desc_corr),
          .m_evt_desc_uncorr(column_desc_uncorr),
          .m_evt_data_corr(evt_data_corr[port]),
          .m_evt_data_uncorr(evt_data_uncorr[port]),
          .m_evt_discard(evt_discard[port]),
          .m_evt_discard_reason(column_discard_reason),
          .m_evt_packet_out(evt_packet_out[port]),
          .m_evt_out_class(column_out_class),
          .m_evt_out_bytes(column_out_bytes),
          .m_evt_out_poisoned(column_out_poisoned),
          .m_evt_res_valid(column_res_valid),
          .m_evt_res_time(column_res_time),
          .m_axis_tdata(m_axis_tdata[port*`MCQ_WORD_W+:`MCQ_WORD_W]),
          .m_axis_tvalid(column_tvalid[port]),
          .m_axis_tready(column_tready[port]),
          .m_axis_tlast(m_axis_tlast[port]),
          .m_axis_tuser(m_axis_tuser[port])
      );
    end
  endgenerate

endmodule
