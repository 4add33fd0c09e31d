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
  localparam ROW_INDEX_W = $clog2(NUM_PORTS);

  // Resets
  wire core_rst;
  wire link_core_rst;
  wire link_rst;
  wire core_link_rst;
  wire link_port_hold;

  mcq_reset u_reset (
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .link_clk      (link_clk),
      .link_rst_n    (link_rst_n),
      .core_rst      (core_rst),
      .link_core_rst (link_core_rst),
      .link_rst      (link_rst),
      .core_link_rst (core_link_rst),
      .link_port_hold(link_port_hold)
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
  wire [                       NUM_PORTS-1:0] cfg_col_mark_enable;
  wire [      NUM_PORTS*`MCQ_MARK_THRS_W-1:0] cfg_col_mark_threshold;

  // Row drain and containment
  wire [                  `MCQ_TIMEOUT_W-1:0] cfg_hol_timeout;
  wire [                 `MCQ_PLANE_ID_W-1:0] cfg_plane_id;
  wire                                        cfg_plane_check;
  wire                                        cfg_stamp_source;
  wire                                        cfg_stamp_residence;
  wire [                       NUM_PORTS-1:0] cfg_row_apply;
  wire                                        ctl_drain_go;
  wire [              `MCQ_DRAIN_INDEX_W-1:0] ctl_drain_row;
  wire                                        ctl_drain_discard;
  wire                                        ctl_drain_resume;
  wire [                       NUM_PORTS-1:0] ctl_row_apply;
  wire [                       NUM_PORTS-1:0] ctl_row_hold;
  wire [                       NUM_PORTS-1:0] ctl_row_discard;
  wire                                        ctl_hol_tick;
  wire [                       NUM_PORTS-1:0] ingress_idle;
  wire [                       NUM_PORTS-1:0] dep_idle;
  wire [             NUM_PORTS*NUM_PORTS-1:0] column_empty;

  // Register accesses forwarded to the statistics unit
  wire                                        fwd_valid;
  wire [                 `MCQ_APB_ADDR_W-1:0] fwd_addr;
  wire                                        fwd_write;
  wire [                 `MCQ_APB_DATA_W-1:0] fwd_wdata;
  wire [               `MCQ_APB_DATA_W/8-1:0] fwd_strb;
  wire                                        fwd_ack;
  wire [                 `MCQ_APB_DATA_W-1:0] fwd_rdata;
  wire                                        fwd_error;

  // Ingress events, one per row
  wire [                       NUM_PORTS-1:0] evt_packet_in;
  wire [          NUM_PORTS*`MCQ_CLASS_W-1:0] evt_in_class;
  wire [            NUM_PORTS*`MCQ_LEN_W-1:0] evt_in_bytes;
  wire [                       NUM_PORTS-1:0] evt_protocol;
  wire [                       NUM_PORTS-1:0] evt_disabled;
  wire [                       NUM_PORTS-1:0] evt_marked;
  wire [                       NUM_PORTS-1:0] evt_link_loss;
  wire [                       NUM_PORTS-1:0] evt_length;
  wire [                       NUM_PORTS-1:0] evt_plane;

  // Column events, per row vectors at [c*N +: N]
  wire [             NUM_PORTS*NUM_PORTS-1:0] evt_credit_viol;
  wire [             NUM_PORTS*NUM_PORTS-1:0] evt_desc_corr;
  wire [             NUM_PORTS*NUM_PORTS-1:0] evt_desc_uncorr;
  wire [                       NUM_PORTS-1:0] evt_data_corr;
  wire [                       NUM_PORTS-1:0] evt_data_uncorr;
  wire [                       NUM_PORTS-1:0] evt_discard;
  wire [           NUM_PORTS*`MCQ_DISC_W-1:0] evt_discard_reason;
  wire [                       NUM_PORTS-1:0] evt_packet_out;
  wire [          NUM_PORTS*`MCQ_CLASS_W-1:0] evt_out_class;
  wire [            NUM_PORTS*`MCQ_LEN_W-1:0] evt_out_bytes;
  wire [                       NUM_PORTS-1:0] evt_out_poisoned;
  wire [                       NUM_PORTS-1:0] evt_res_valid;
  wire [          NUM_PORTS*`MCQ_STAMP_W-1:0] evt_res_time;
  wire [                       NUM_PORTS-1:0] evt_congested;
  wire [                       NUM_PORTS-1:0] evt_drain_done;

  // Error injection, armed per column
  wire [                       NUM_PORTS-1:0] inject_arm;
  wire [             `MCQ_INJECT_INDEX_W-1:0] inject_row;
  wire [            `MCQ_INJECT_TARGET_W-1:0] inject_target;
  wire [              `MCQ_INJECT_LANE_W-1:0] inject_lane;
  wire                                        inject_double;
  wire                                        inject_generation;
  wire [                       NUM_PORTS-1:0] inject_done;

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
  wire [           NUM_PORTS*`MCQ_TIME_W-1:0] row_stamp;
  wire [                       NUM_PORTS-1:0] row_stamped;

  // Column selects (column c at [c*N +: N]) and departures
  wire [             NUM_PORTS*NUM_PORTS-1:0] column_sel;
  wire [             NUM_PORTS*NUM_PORTS-1:0] column_dep_valid;
  wire [NUM_PORTS*NUM_PORTS*`MCQ_CLASS_W-1:0] column_dep_class;
  wire [             NUM_PORTS*NUM_PORTS-1:0] credit_dep_valid;
  wire [NUM_PORTS*NUM_PORTS*`MCQ_CLASS_W-1:0] credit_dep_class;

  // Port ganging, group g at [g], lane buses of port p at [p]
  localparam GROUPS = NUM_PORTS / `MCQ_GANG_LANES;

  wire [                   GROUPS-1:0] gang_active;
  wire [                   GROUPS-1:0] gang_next;

  // Copies of the gang state, read only by the top-level checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         NUM_PORTS*GROUPS-1:0] gang_copy;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [                   GROUPS-1:0] gang_block;
  wire [                   GROUPS-1:0] gang_switch;
  wire [                NUM_PORTS-1:0] gang_ack;
  wire [                NUM_PORTS-1:0] row_beat_first;
  wire [                NUM_PORTS-1:0] row_beat_last;
  wire [   NUM_PORTS*`MCQ_WORDS_W-1:0] row_beats;
  wire [                NUM_PORTS-1:0] lane_ready;
  wire [                NUM_PORTS-1:0] lane_seen;
  wire [                NUM_PORTS-1:0] lane_error;
  wire [                NUM_PORTS-1:0] lane_loss;
  wire [                NUM_PORTS-1:0] lane_length;

  // Leader broadcasts, driven by every port and column
  // Only the leader's copy is read, by the four lanes of its group, so the
  // copies of the other lanes are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                NUM_PORTS-1:0] lead_start;
  wire [                NUM_PORTS-1:0] lead_enable;
  wire [                NUM_PORTS-1:0] lead_drop;
  wire [                NUM_PORTS-1:0] lead_mark;
  wire [      NUM_PORTS*NUM_PORTS-1:0] lead_mask;
  wire [   NUM_PORTS*`MCQ_CLASS_W-1:0] lead_class;
  wire [   NUM_PORTS*`MCQ_WORDS_W-1:0] lead_words;
  wire [   NUM_PORTS*`MCQ_UNITS_W-1:0] lead_units;
  wire [   NUM_PORTS*`MCQ_WORDS_W-1:0] lead_beats;
  wire [                NUM_PORTS-1:0] lead_stamped;
  wire [      NUM_PORTS*NUM_PORTS-1:0] gang_cmd_sel;
  wire [      NUM_PORTS*NUM_PORTS-1:0] gang_cmd_free_sel;
  wire [                NUM_PORTS-1:0] gang_cmd_op;
  wire [   NUM_PORTS*`MCQ_CLASS_W-1:0] gang_cmd_class;
  wire [                NUM_PORTS-1:0] gang_cmd_first;
  wire [                NUM_PORTS-1:0] gang_cmd_last;
  wire [   NUM_PORTS*`MCQ_WORDS_W-1:0] gang_cmd_words;
  wire [NUM_PORTS*`MCQ_GANG_LANES-1:0] gang_cmd_lane_pad;
  wire [                NUM_PORTS-1:0] gang_cmd_row_gang;
  wire [                NUM_PORTS-1:0] gang_meta_valid;
  wire [                NUM_PORTS-1:0] gang_meta_drop;
  wire [                NUM_PORTS-1:0] gang_meta_filler;
  wire [    NUM_PORTS*ROW_INDEX_W-1:0] gang_meta_row;
  wire [              NUM_PORTS*2-1:0] gang_credit_return;
  wire [      NUM_PORTS*NUM_PORTS-1:0] set_clear;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                NUM_PORTS-1:0] gang_poison;
  wire [                NUM_PORTS-1:0] egress_idle;

  mcq_cfg #(
      .NUM_PORTS(NUM_PORTS)
  ) u_cfg (
      .clk                   (core_clk),
      .rst                   (core_rst),
      .s_apb_paddr           (s_apb_paddr),
      .s_apb_psel            (s_apb_psel),
      .s_apb_penable         (s_apb_penable),
      .s_apb_pwrite          (s_apb_pwrite),
      .s_apb_pwdata          (s_apb_pwdata),
      .s_apb_pstrb           (s_apb_pstrb),
      .s_apb_pprot           (s_apb_pprot),
      .s_apb_prdata          (s_apb_prdata),
      .s_apb_pready          (s_apb_pready),
      .s_apb_pslverr         (s_apb_pslverr),
      .cfg_in_enable         (cfg_in_enable),
      .cfg_out_enable        (cfg_out_enable),
      .cfg_hol_timeout       (cfg_hol_timeout),
      .cfg_row_mode          (cfg_row_mode),
      .cfg_row_base          (cfg_row_base),
      .cfg_row_size          (cfg_row_size),
      .cfg_row_epoch         (cfg_row_epoch),
      .cfg_row_apply         (cfg_row_apply),
      .ctl_drain_go          (ctl_drain_go),
      .ctl_drain_row         (ctl_drain_row),
      .ctl_drain_discard     (ctl_drain_discard),
      .ctl_drain_resume      (ctl_drain_resume),
      .ctl_row_apply         (ctl_row_apply),
      .cfg_col_ct_enable     (cfg_col_ct_enable),
      .cfg_col_ct_threshold  (cfg_col_ct_threshold),
      .cfg_col_quanta        (cfg_col_quanta),
      .cfg_col_mark_enable   (cfg_col_mark_enable),
      .cfg_col_mark_threshold(cfg_col_mark_threshold),
      .cfg_gang_active       (gang_active),
      .cfg_gang_next         (gang_next),
      .cfg_gang_block        (gang_block),
      .cfg_plane_id          (cfg_plane_id),
      .cfg_plane_check       (cfg_plane_check),
      .cfg_stamp_source      (cfg_stamp_source),
      .cfg_stamp_residence   (cfg_stamp_residence),
      .ctl_gang_switch       (gang_switch),
      .m_fwd_valid           (fwd_valid),
      .m_fwd_addr            (fwd_addr),
      .m_fwd_write           (fwd_write),
      .m_fwd_wdata           (fwd_wdata),
      .m_fwd_strb            (fwd_strb),
      .s_fwd_ack             (fwd_ack),
      .s_fwd_rdata           (fwd_rdata),
      .s_fwd_error           (fwd_error)
  );

  // Statistics and interrupts
  mcq_stats #(
      .NUM_PORTS(NUM_PORTS)
  ) u_stats (
      .clk                  (core_clk),
      .rst                  (core_rst),
      .s_fwd_valid          (fwd_valid),
      .s_fwd_addr           (fwd_addr),
      .s_fwd_write          (fwd_write),
      .s_fwd_wdata          (fwd_wdata),
      .s_fwd_strb           (fwd_strb),
      .m_fwd_ack            (fwd_ack),
      .m_fwd_rdata          (fwd_rdata),
      .m_fwd_error          (fwd_error),
      .s_evt_packet_in      (evt_packet_in),
      .s_evt_in_class       (evt_in_class),
      .s_evt_in_bytes       (evt_in_bytes),
      .s_evt_protocol       (evt_protocol),
      .s_evt_disabled       (evt_disabled),
      .s_evt_marked         (evt_marked),
      .s_evt_link_loss      (evt_link_loss),
      .s_evt_length         (evt_length),
      .s_evt_plane          (evt_plane),
      .s_evt_credit_viol    (evt_credit_viol),
      .s_evt_desc_corr      (evt_desc_corr),
      .s_evt_desc_uncorr    (evt_desc_uncorr),
      .s_evt_data_corr      (evt_data_corr),
      .s_evt_data_uncorr    (evt_data_uncorr),
      .s_evt_discard        (evt_discard),
      .s_evt_discard_reason (evt_discard_reason),
      .s_evt_packet_out     (evt_packet_out),
      .s_evt_out_class      (evt_out_class),
      .s_evt_out_bytes      (evt_out_bytes),
      .s_evt_out_poisoned   (evt_out_poisoned),
      .s_evt_res_valid      (evt_res_valid),
      .s_evt_res_time       (evt_res_time),
      .s_evt_congested      (evt_congested),
      .s_evt_drain_done     (evt_drain_done),
      .cfg_inject_arm       (inject_arm),
      .cfg_inject_row       (inject_row),
      .cfg_inject_target    (inject_target),
      .cfg_inject_lane      (inject_lane),
      .cfg_inject_double    (inject_double),
      .cfg_inject_generation(inject_generation),
      .s_inject_done        (inject_done),
      .irq                  (irq)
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
      .s_link_rst     (core_link_rst),
      .s_ingress_idle (ingress_idle),
      .s_dep_idle     (dep_idle),
      .s_column_empty (column_empty),
      .ctl_row_hold   (ctl_row_hold),
      .ctl_row_discard(ctl_row_discard),
      .ctl_row_apply  (ctl_row_apply),
      .evt_drain_done (evt_drain_done),
      .ctl_hol_tick   (ctl_hol_tick),
      .cfg_gang_active(gang_active),
      .cfg_gang_block (gang_block),
      .s_gang_ack     (gang_ack),
      .s_egress_idle  (egress_idle),
      .ctl_gang_switch(gang_switch)
  );

  // Hold the handshakes while a reset is in effect
  // Both halves of each handshake are gated by the same link-clock register,
  // so the logic inside never takes a word as moved that the port did not
  // show. The reset pins reach their synchronizers only, because a pin that
  // fell between two edges would otherwise tear the FIFO pointers.
  wire                 ports_live;
  wire [NUM_PORTS-1:0] port_tvalid;
  wire [NUM_PORTS-1:0] port_tready;
  wire [NUM_PORTS-1:0] port_credit_tvalid;
  wire [NUM_PORTS-1:0] port_credit_tready;
  wire [NUM_PORTS-1:0] column_tvalid;
  wire [NUM_PORTS-1:0] column_tready;

  assign ports_live = !link_port_hold;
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
      localparam LANE = port % `MCQ_GANG_LANES;
      localparam LEADER = port - LANE;

      wire [`MCQ_GANG_LANES-2:0] other_poison;
      wire [      NUM_PORTS-1:0] row_gang;
      reg  [         GROUPS-1:0] gang_copy_reg;

      // Keep a copy of the gang state for the port and its column
      // Every port and column reads the state, which would load a single
      // register with about 170 pins at 32 ports. Each copy takes the same
      // next value as the state in mcq_cfg, so it equals the state in every
      // cycle. The keep attribute stops synthesis from merging the copies,
      // which have the same inputs, back into one register.
      (* keep *)
      always @(posedge core_clk) begin
        if (core_rst) begin
          gang_copy_reg <= {GROUPS{1'b0}};
        end else begin
          gang_copy_reg <= gang_next;
        end
      end

      assign gang_copy[port*GROUPS+:GROUPS] = gang_copy_reg;

      for (other = 0; other < NUM_PORTS; other = other + 1) begin : g_row_gang
        assign row_gang[other] = gang_copy_reg[other/`MCQ_GANG_LANES];
      end

      // Gather the poison of the other three lanes of the group
      assign other_poison = {
        gang_poison[LEADER+(LANE+3)%`MCQ_GANG_LANES],
        gang_poison[LEADER+(LANE+2)%`MCQ_GANG_LANES],
        gang_poison[LEADER+(LANE+1)%`MCQ_GANG_LANES]
      };


      // Place the ingress and credit unit of row port
      mcq_port u_port (
          .link_clk(link_clk),
          .link_rst(link_rst),
          .link_core_rst(link_core_rst),
          .core_clk(core_clk),
          .core_rst(core_rst),
          .s_axis_tdata(s_axis_tdata[port*`MCQ_WORD_W+:`MCQ_WORD_W]),
          .s_axis_tvalid(port_tvalid[port]),
          .s_axis_tready(port_tready[port]),
          .s_axis_tlast(s_axis_tlast[port]),
          .s_axis_tuser(s_axis_tuser[port]),
          .cfg_mode(cfg_row_mode[port*`MCQ_MODE_W+:`MCQ_MODE_W]),
          .cfg_epoch(cfg_row_epoch[port]),
          .cfg_out_enable(cfg_out_enable),
          .cfg_in_enable(cfg_in_enable[port]),
          .ctl_hold(ctl_row_hold[port]),
          .m_ingress_idle(ingress_idle[port]),
          .m_dep_idle(dep_idle[port]),
          .m_row_valid(row_valid[port]),
          .m_row_first(row_first[port]),
          .m_row_last(row_last[port]),
          .m_row_data(row_data[port*`MCQ_CODE_W+:`MCQ_CODE_W]),
          .m_row_mask(row_mask[port*NUM_PORTS+:NUM_PORTS]),
          .m_row_class(row_class[port*`MCQ_CLASS_W+:`MCQ_CLASS_W]),
          .m_row_words(row_words[port*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .m_row_units(row_units[port*`MCQ_UNITS_W+:`MCQ_UNITS_W]),
          .m_row_mark(row_mark[port]),
          .m_row_error(row_error[port]),
          .m_row_stamp(row_stamp[port*`MCQ_TIME_W+:`MCQ_TIME_W]),
          .m_row_stamped(row_stamped[port]),
          .m_evt_protocol(evt_protocol[port]),
          .m_evt_marked(evt_marked[port]),
          .m_evt_link_loss(evt_link_loss[port]),
          .m_evt_length(evt_length[port]),
          .m_evt_packet_in(evt_packet_in[port]),
          .m_evt_in_class(evt_in_class[port*`MCQ_CLASS_W+:`MCQ_CLASS_W]),
          .m_evt_in_bytes(evt_in_bytes[port*`MCQ_LEN_W+:`MCQ_LEN_W]),
          .m_evt_disabled(evt_disabled[port]),
          .m_evt_plane(evt_plane[port]),
          .s_dep_valid(credit_dep_valid[port*NUM_PORTS+:NUM_PORTS]),
          .s_dep_class(credit_dep_class[port*NUM_PORTS*`MCQ_CLASS_W+:NUM_PORTS*`MCQ_CLASS_W]),
          .m_credit_tdata(m_credit_tdata[port*`MCQ_CREDIT_W+:`MCQ_CREDIT_W]),
          .m_credit_tvalid(port_credit_tvalid[port]),
          .m_credit_tready(port_credit_tready[port]),
          .cfg_lane(LANE[1:0]),
          .cfg_row_gang(gang_copy_reg[port/`MCQ_GANG_LANES]),
          .cfg_gang_active(gang_copy_reg),
          .cfg_gang_block(gang_block),
          .cfg_plane_id(cfg_plane_id),
          .cfg_plane_check(cfg_plane_check),
          .cfg_stamp_residence(cfg_stamp_residence),
          .m_gang_ack(gang_ack[port]),
          .m_row_beat_first(row_beat_first[port]),
          .m_row_beat_last(row_beat_last[port]),
          .m_row_beats(row_beats[port*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .m_gang_ready(lane_ready[port]),
          .m_gang_seen(lane_seen[port]),
          .m_gang_error(lane_error[port]),
          .m_gang_loss(lane_loss[port]),
          .m_gang_length(lane_length[port]),
          .m_gang_start(lead_start[port]),
          .m_gang_enable(lead_enable[port]),
          .m_gang_drop(lead_drop[port]),
          .m_gang_mark(lead_mark[port]),
          .m_gang_mask(lead_mask[port*NUM_PORTS+:NUM_PORTS]),
          .m_gang_class(lead_class[port*`MCQ_CLASS_W+:`MCQ_CLASS_W]),
          .m_gang_words(lead_words[port*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .m_gang_units(lead_units[port*`MCQ_UNITS_W+:`MCQ_UNITS_W]),
          .m_gang_beats(lead_beats[port*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .m_gang_stamped(lead_stamped[port]),
          .s_gang_ready(lane_ready[LEADER+:`MCQ_GANG_LANES]),
          .s_gang_seen(lane_seen[LEADER+:`MCQ_GANG_LANES]),
          .s_gang_error(lane_error[LEADER+:`MCQ_GANG_LANES]),
          .s_gang_loss(lane_loss[LEADER+:`MCQ_GANG_LANES]),
          .s_gang_length(lane_length[LEADER+:`MCQ_GANG_LANES]),
          .s_gang_start(lead_start[LEADER]),
          .s_gang_enable(lead_enable[LEADER]),
          .s_gang_drop(lead_drop[LEADER]),
          .s_gang_mark(lead_mark[LEADER]),
          .s_gang_mask(lead_mask[LEADER*NUM_PORTS+:NUM_PORTS]),
          .s_gang_class(lead_class[LEADER*`MCQ_CLASS_W+:`MCQ_CLASS_W]),
          .s_gang_words(lead_words[LEADER*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .s_gang_units(lead_units[LEADER*`MCQ_UNITS_W+:`MCQ_UNITS_W]),
          .s_gang_beats(lead_beats[LEADER*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .s_gang_stamped(lead_stamped[LEADER])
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
          .s_row_stamped(row_stamped),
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
          .cfg_stamp_source(cfg_stamp_source),
          .cfg_mark_enable(cfg_col_mark_enable[port]),
          .cfg_mark_threshold(cfg_col_mark_threshold[port*`MCQ_MARK_THRS_W+:`MCQ_MARK_THRS_W]),
          .cfg_inject_arm(inject_arm[port]),
          .cfg_inject_row(inject_row),
          .cfg_inject_target(inject_target),
          .cfg_inject_lane(inject_lane),
          .cfg_inject_double(inject_double),
          .cfg_inject_generation(inject_generation),
          .m_inject_done(inject_done[port]),
          .m_row_empty(column_empty[port*NUM_PORTS+:NUM_PORTS]),
          .m_dep_valid(column_dep_valid[port*NUM_PORTS+:NUM_PORTS]),
          .m_dep_class(column_dep_class[port*NUM_PORTS*`MCQ_CLASS_W+:NUM_PORTS*`MCQ_CLASS_W]),
          .m_evt_credit_viol(evt_credit_viol[port*NUM_PORTS+:NUM_PORTS]),
          .m_evt_desc_corr(evt_desc_corr[port*NUM_PORTS+:NUM_PORTS]),
          .m_evt_desc_uncorr(evt_desc_uncorr[port*NUM_PORTS+:NUM_PORTS]),
          .m_evt_data_corr(evt_data_corr[port]),
          .m_evt_data_uncorr(evt_data_uncorr[port]),
          .m_evt_discard(evt_discard[port]),
          .m_evt_discard_reason(evt_discard_reason[port*`MCQ_DISC_W+:`MCQ_DISC_W]),
          .m_evt_packet_out(evt_packet_out[port]),
          .m_evt_out_class(evt_out_class[port*`MCQ_CLASS_W+:`MCQ_CLASS_W]),
          .m_evt_out_bytes(evt_out_bytes[port*`MCQ_LEN_W+:`MCQ_LEN_W]),
          .m_evt_out_poisoned(evt_out_poisoned[port]),
          .m_evt_res_valid(evt_res_valid[port]),
          .m_evt_res_time(evt_res_time[port*`MCQ_STAMP_W+:`MCQ_STAMP_W]),
          .m_evt_congested(evt_congested[port]),
          .m_axis_tdata(m_axis_tdata[port*`MCQ_WORD_W+:`MCQ_WORD_W]),
          .m_axis_tvalid(column_tvalid[port]),
          .m_axis_tready(column_tready[port]),
          .m_axis_tlast(m_axis_tlast[port]),
          .m_axis_tuser(m_axis_tuser[port]),
          .s_row_beat_first(row_beat_first),
          .s_row_beat_last(row_beat_last),
          .s_row_beats(row_beats),
          .cfg_col_gang(gang_copy_reg[port/`MCQ_GANG_LANES]),
          .cfg_col_lane(LANE[1:0]),
          .cfg_row_gang(row_gang),
          .m_gang_cmd_sel(gang_cmd_sel[port*NUM_PORTS+:NUM_PORTS]),
          .m_gang_cmd_free_sel(gang_cmd_free_sel[port*NUM_PORTS+:NUM_PORTS]),
          .m_gang_cmd_op(gang_cmd_op[port]),
          .m_gang_cmd_class(gang_cmd_class[port*`MCQ_CLASS_W+:`MCQ_CLASS_W]),
          .m_gang_cmd_first(gang_cmd_first[port]),
          .m_gang_cmd_last(gang_cmd_last[port]),
          .m_gang_cmd_words(gang_cmd_words[port*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .m_gang_cmd_lane_pad(gang_cmd_lane_pad[port*`MCQ_GANG_LANES+:`MCQ_GANG_LANES]),
          .m_gang_cmd_row_gang(gang_cmd_row_gang[port]),
          .m_gang_meta_valid(gang_meta_valid[port]),
          .m_gang_meta_drop(gang_meta_drop[port]),
          .m_gang_meta_filler(gang_meta_filler[port]),
          .m_gang_meta_row(gang_meta_row[port*ROW_INDEX_W+:ROW_INDEX_W]),
          .s_gang_cmd_sel(gang_cmd_sel[LEADER*NUM_PORTS+:NUM_PORTS]),
          .s_gang_cmd_free_sel(gang_cmd_free_sel[LEADER*NUM_PORTS+:NUM_PORTS]),
          .s_gang_cmd_op(gang_cmd_op[LEADER]),
          .s_gang_cmd_class(gang_cmd_class[LEADER*`MCQ_CLASS_W+:`MCQ_CLASS_W]),
          .s_gang_cmd_first(gang_cmd_first[LEADER]),
          .s_gang_cmd_last(gang_cmd_last[LEADER]),
          .s_gang_cmd_words(gang_cmd_words[LEADER*`MCQ_WORDS_W+:`MCQ_WORDS_W]),
          .s_gang_cmd_lane_pad(gang_cmd_lane_pad[LEADER*`MCQ_GANG_LANES+:`MCQ_GANG_LANES]),
          .s_gang_cmd_row_gang(gang_cmd_row_gang[LEADER]),
          .s_gang_meta_valid(gang_meta_valid[LEADER]),
          .s_gang_meta_drop(gang_meta_drop[LEADER]),
          .s_gang_meta_filler(gang_meta_filler[LEADER]),
          .s_gang_meta_row(gang_meta_row[LEADER*ROW_INDEX_W+:ROW_INDEX_W]),
          .m_gang_credit_return(gang_credit_return[port*2+:2]),
          .s_gang_credit_return(gang_credit_return[LEADER*2+2+:6]),
          .m_gang_poison(gang_poison[port]),
          .s_gang_poison(other_poison),
          .m_set_clear(set_clear[port*NUM_PORTS+:NUM_PORTS]),
          .s_set_clear(set_clear[LEADER*NUM_PORTS+:NUM_PORTS]),
          .m_egress_idle(egress_idle[port])
      );
    end
  endgenerate

endmodule
