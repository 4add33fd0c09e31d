// Configuration registers

`include "mcq_defs.vh"

module mcq_cfg #(
    parameter NUM_PORTS = 32
) (
    input  wire                                             clk,
    input  wire                                             rst,
    input  wire [                      `MCQ_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                                             s_apb_psel,
    input  wire                                             s_apb_penable,
    input  wire                                             s_apb_pwrite,
    input  wire [                      `MCQ_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                    `MCQ_APB_DATA_W/8-1:0] s_apb_pstrb,
    input  wire [                                      2:0] s_apb_pprot,
    output wire [                      `MCQ_APB_DATA_W-1:0] s_apb_prdata,
    output wire                                             s_apb_pready,
    output wire                                             s_apb_pslverr,
    output wire [                            NUM_PORTS-1:0] cfg_in_enable,
    output wire [                            NUM_PORTS-1:0] cfg_out_enable,
    output wire [                       `MCQ_TIMEOUT_W-1:0] cfg_hol_timeout,
    output wire [                NUM_PORTS*`MCQ_MODE_W-1:0] cfg_row_mode,
    output wire [NUM_PORTS*`MCQ_CLASSES*`MCQ_XP_ADDR_W-1:0] cfg_row_base,
    output wire [NUM_PORTS*`MCQ_CLASSES*`MCQ_XP_USED_W-1:0] cfg_row_size,
    output wire [                            NUM_PORTS-1:0] cfg_row_epoch,
    output wire [                            NUM_PORTS-1:0] cfg_row_apply,
    output wire                                             ctl_drain_go,
    output wire [                   `MCQ_DRAIN_INDEX_W-1:0] ctl_drain_row,
    output wire                                             ctl_drain_discard,
    output wire                                             ctl_drain_resume,
    input  wire [                            NUM_PORTS-1:0] ctl_row_apply,
    output wire [                            NUM_PORTS-1:0] cfg_col_ct_enable,
    output wire [        NUM_PORTS*`MCQ_COL_MODE_THR_W-1:0] cfg_col_ct_threshold,
    output wire [NUM_PORTS*`MCQ_CLASSES*`MCQ_QUANTUM_W-1:0] cfg_col_quanta,
    output wire [                            NUM_PORTS-1:0] cfg_col_mark_enable,
    output wire [           NUM_PORTS*`MCQ_MARK_THRS_W-1:0] cfg_col_mark_threshold,
    output wire [            NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_active,
    output wire [            NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_next,
    output wire [            NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_block,
    input  wire [            NUM_PORTS/`MCQ_GANG_LANES-1:0] ctl_gang_switch,
    output wire [                      `MCQ_PLANE_ID_W-1:0] cfg_plane_id,
    output wire                                             cfg_plane_check,
    output wire                                             cfg_stamp_source,
    output wire                                             cfg_stamp_residence,
    output wire                                             m_fwd_valid,
    output wire [                      `MCQ_APB_ADDR_W-1:0] m_fwd_addr,
    output wire                                             m_fwd_write,
    output wire [                      `MCQ_APB_DATA_W-1:0] m_fwd_wdata,
    output wire [                    `MCQ_APB_DATA_W/8-1:0] m_fwd_strb,
    input  wire                                             s_fwd_ack,
    input  wire [                      `MCQ_APB_DATA_W-1:0] s_fwd_rdata,
    input  wire                                             s_fwd_error
);

  localparam DATA_W = `MCQ_APB_DATA_W;
  localparam ADDR_W = `MCQ_APB_ADDR_W;
  localparam INDEX_W = `MCQ_COMMIT_INDEX_W;
  localparam REGION_W = `MCQ_CLASSES * `MCQ_ROW_REGION_SIZE_W;
  localparam QUANTA_W = `MCQ_CLASSES * `MCQ_QUANTUM_W;
  localparam THR_W = `MCQ_COL_MODE_THR_W;
  localparam MARK_W = `MCQ_MARK_THR_W;
  localparam MARKS_W = `MCQ_MARK_THRS_W;
  localparam BASE_W = `MCQ_CLASSES * `MCQ_XP_ADDR_W;
  localparam SIZE_W = `MCQ_CLASSES * `MCQ_XP_USED_W;
  localparam LANES = `MCQ_GANG_LANES;
  localparam GROUPS = NUM_PORTS / LANES;

  // PARAM fields
  localparam PARAM_PORTS_LSB = 0;
  localparam PARAM_PORTS_W = 8;
  localparam PARAM_DEPTH_LSB = 8;
  localparam PARAM_DEPTH_W = 16;

  // Address windows
  localparam integer ROW_SHIFT = log2(`MCQ_REG_ROW_STRIDE);
  localparam integer COL_SHIFT = log2(`MCQ_REG_COL_STRIDE);
  localparam integer MARK_STRIDE_VALUE = {16'd0, `MCQ_REG_COL_MARK_STRIDE};
  localparam integer MARK_SHIFT = log2(MARK_STRIDE_VALUE);
  localparam integer ROW_SPAN_VALUE = NUM_PORTS * `MCQ_REG_ROW_STRIDE;
  localparam integer COL_SPAN_VALUE = NUM_PORTS * `MCQ_REG_COL_STRIDE;
  localparam integer MARK_SPAN_VALUE = NUM_PORTS * MARK_STRIDE_VALUE;
  localparam integer STAT_SPAN_VALUE = NUM_PORTS * `MCQ_REG_STAT_STRIDE;
  localparam [ADDR_W-1:0] ROW_END = `MCQ_REG_ROW_BASE + ROW_SPAN_VALUE[ADDR_W-1:0];
  localparam [ADDR_W-1:0] COL_END = `MCQ_REG_COL_BASE + COL_SPAN_VALUE[ADDR_W-1:0];
  localparam [ADDR_W-1:0] MARK_END = `MCQ_REG_COL_MARK_BASE + MARK_SPAN_VALUE[ADDR_W-1:0];
  localparam [ADDR_W-1:0] STAT_END = `MCQ_REG_STAT_BASE + STAT_SPAN_VALUE[ADDR_W-1:0];
  localparam integer ROW_FIELD_VALUE = `MCQ_REG_ROW_STRIDE - 1;
  localparam integer COL_FIELD_VALUE = `MCQ_REG_COL_STRIDE - 1;
  localparam [ADDR_W-1:0] ROW_FIELD_MASK = ROW_FIELD_VALUE[ADDR_W-1:0];
  localparam [ADDR_W-1:0] COL_FIELD_MASK = COL_FIELD_VALUE[ADDR_W-1:0];

  // Constant fields
  localparam integer PORTS_VALUE = NUM_PORTS;
  localparam integer DEPTH_VALUE = `MCQ_XP_DEPTH;
  localparam [INDEX_W:0] PORT_LIMIT = PORTS_VALUE[INDEX_W:0];
  localparam [`MCQ_XP_USED_W+1:0] REGION_LIMIT = DEPTH_VALUE[`MCQ_XP_USED_W+1:0];

  // Reset values
  localparam [THR_W-1:0] RESET_THRESHOLD = 1;
  localparam [`MCQ_QUANTUM_W-1:0] RESET_QUANTUM = 40;
  localparam [REGION_W-1:0] RESET_REGION = DEPTH_VALUE[REGION_W-1:0];
  localparam [SIZE_W-1:0] RESET_SIZE = DEPTH_VALUE[SIZE_W-1:0];
  localparam integer MIN_REGION_VALUE = `MCQ_MIN_REGION;
  localparam [`MCQ_ROW_REGION_SIZE_W-1:0] MIN_REGION = MIN_REGION_VALUE[`MCQ_ROW_REGION_SIZE_W-1:0];

  function automatic integer log2;
    input integer value;
    integer remaining;
    begin
      log2 = 0;
      for (remaining = value; remaining > 1; remaining = remaining / 2) begin
        log2 = log2 + 1;
      end
    end
  endfunction

  // Expand the byte strobes
  wire [DATA_W-1:0] write_mask;

  genvar byte_lane;

  generate
    for (byte_lane = 0; byte_lane < DATA_W / 8; byte_lane = byte_lane + 1) begin : g_strobe
      assign write_mask[byte_lane*8+:8] = {8{s_apb_pstrb[byte_lane]}};
    end
  endgenerate

  // Decode the address
  wire [ADDR_W-1:0] row_offset = s_apb_paddr - `MCQ_REG_ROW_BASE;
  wire [ADDR_W-1:0] col_offset = s_apb_paddr - `MCQ_REG_COL_BASE;
  wire [ADDR_W-1:0] mark_offset = s_apb_paddr - `MCQ_REG_COL_MARK_BASE;
  wire [ADDR_W-1:0] row_index = row_offset >> ROW_SHIFT;
  wire [ADDR_W-1:0] col_index = col_offset >> COL_SHIFT;
  wire [ADDR_W-1:0] mark_index = mark_offset >> MARK_SHIFT;
  wire [ADDR_W-1:0] row_field = row_offset & ROW_FIELD_MASK;
  wire [ADDR_W-1:0] col_field = col_offset & COL_FIELD_MASK;

  wire aligned = s_apb_paddr[1:0] == 2'b00;
  wire in_row = s_apb_paddr >= `MCQ_REG_ROW_BASE && s_apb_paddr < ROW_END;
  wire in_col = s_apb_paddr >= `MCQ_REG_COL_BASE && s_apb_paddr < COL_END;
  wire in_mark = s_apb_paddr >= `MCQ_REG_COL_MARK_BASE && s_apb_paddr < MARK_END;
  wire in_stat = s_apb_paddr >= `MCQ_REG_STAT_BASE && s_apb_paddr < STAT_END;

  wire sel_row_mode = in_row && row_field == `MCQ_REG_ROW_MODE;
  wire sel_row_region = in_row && row_field == `MCQ_REG_ROW_REGION;
  wire sel_col_mode = in_col && col_field == `MCQ_REG_COL_MODE;
  wire sel_col_quanta = in_col && col_field == `MCQ_REG_COL_QUANTA;

  // Statistics, interrupt and injection registers answer from mcq_stats
  wire in_global_stat = s_apb_paddr >= `MCQ_REG_ECC_CORR && s_apb_paddr <= `MCQ_REG_PROTO_ERRORS;
  wire forward = aligned && (in_stat || in_global_stat || s_apb_paddr == `MCQ_REG_INT_STATUS ||
      s_apb_paddr == `MCQ_REG_INT_ENABLE || s_apb_paddr == `MCQ_REG_INT_SET ||
      s_apb_paddr == `MCQ_REG_ECC_INJECT);

  // Read a command through the strobes
  // A byte left unwritten counts as zero, so an index byte that is not
  // written names index 0, and a go bit that is not written is no command.
  wire [DATA_W-1:0] write_bits = s_apb_pwdata & write_mask;
  wire [INDEX_W-1:0] commit_index = write_bits[INDEX_W-1:0];
  wire commit_go = write_bits[`MCQ_COMMIT_GO];
  wire commit_in_range = {1'b0, commit_index} < PORT_LIMIT;

  // Select the quanta check and the gang role of the named port
  wire [NUM_PORTS-1:0] col_quanta_ok;
  wire [NUM_PORTS-1:0] gang_member;
  reg commit_quanta_ok;
  reg commit_member;

  integer check_port;

  always @* begin
    commit_quanta_ok = 1'b0;
    commit_member    = 1'b0;
    for (check_port = 0; check_port < NUM_PORTS; check_port = check_port + 1) begin
      if (commit_index == check_port[INDEX_W-1:0]) begin
        commit_quanta_ok = col_quanta_ok[check_port];
        commit_member    = gang_member[check_port];
      end
    end
  end

  // Registers
  reg [NUM_PORTS-1:0] in_enable_reg;
  reg [NUM_PORTS-1:0] out_enable_reg;
  reg [`MCQ_TIMEOUT_W-1:0] timeout_shadow_reg;
  reg [`MCQ_TIMEOUT_W-1:0] timeout_reg;
  reg [`MCQ_PLANE_ID_W-1:0] plane_id_shadow_reg;
  reg plane_check_shadow_reg;
  reg stamp_source_shadow_reg;
  reg stamp_residence_shadow_reg;
  reg [`MCQ_PLANE_ID_W-1:0] plane_id_reg;
  reg plane_check_reg;
  reg stamp_source_reg;
  reg stamp_residence_reg;
  reg [NUM_PORTS-1:0] row_pending_reg;
  reg [NUM_PORTS-1:0] commit_error_reg;
  reg [NUM_PORTS*`MCQ_MODE_W-1:0] row_mode_shadow_reg;
  reg [NUM_PORTS*REGION_W-1:0] row_region_shadow_reg;
  reg [NUM_PORTS-1:0] row_check_ok_reg;
  reg [NUM_PORTS*`MCQ_MODE_W-1:0] row_mode_staged_reg;
  reg [NUM_PORTS*BASE_W-1:0] row_base_staged_reg;
  reg [NUM_PORTS*SIZE_W-1:0] row_size_staged_reg;
  reg [NUM_PORTS*`MCQ_MODE_W-1:0] row_mode_reg;
  reg [NUM_PORTS*BASE_W-1:0] row_base_reg;
  reg [NUM_PORTS*SIZE_W-1:0] row_size_reg;
  reg [NUM_PORTS-1:0] row_epoch_reg;
  reg [NUM_PORTS-1:0] row_apply_reg;
  reg [NUM_PORTS-1:0] drain_status_reg;
  reg [NUM_PORTS-1:0] col_ct_shadow_reg;
  reg [NUM_PORTS*THR_W-1:0] col_threshold_shadow_reg;
  reg [NUM_PORTS*QUANTA_W-1:0] col_quanta_shadow_reg;
  reg [NUM_PORTS-1:0] col_ct_reg;
  reg [NUM_PORTS*THR_W-1:0] col_threshold_reg;
  reg [NUM_PORTS*QUANTA_W-1:0] col_quanta_reg;
  reg [NUM_PORTS-1:0] col_mark_enable_shadow_reg;
  reg [NUM_PORTS*MARKS_W-1:0] col_mark_threshold_shadow_reg;
  reg [NUM_PORTS-1:0] col_mark_enable_reg;
  reg [NUM_PORTS*MARKS_W-1:0] col_mark_threshold_reg;
  reg [GROUPS-1:0] gang_shadow_reg;
  reg [GROUPS-1:0] gang_target_reg;
  reg [GROUPS-1:0] gang_pending_reg;
  reg [GROUPS-1:0] gang_active_reg;
  reg [GROUPS-1:0] gang_apply_reg;
  reg [DATA_W-1:0] prdata_reg;
  reg pslverr_reg;
  reg captured_reg;
  reg forward_pending_reg;
  reg forward_lost_reg;

  // Per-port read words, merged by OR below
  wire [NUM_PORTS*DATA_W-1:0] port_read;

  // Row status as software sees it, with the leader's bit at member positions
  wire [NUM_PORTS-1:0] row_pending_view;
  wire [NUM_PORTS-1:0] drain_status_view;
  wire [NUM_PORTS-1:0] row_epoch_view;

  // Select read data and the error
  reg [DATA_W-1:0] read_value;
  reg [DATA_W-1:0] port_read_value;
  reg mapped;
  reg write_refused;

  integer read_port;

  always @* begin
    port_read_value = {DATA_W{1'b0}};
    for (read_port = 0; read_port < NUM_PORTS; read_port = read_port + 1) begin
      port_read_value = port_read_value | port_read[read_port*DATA_W+:DATA_W];
    end
  end

  always @* begin
    read_value    = {DATA_W{1'b0}};
    mapped        = 1'b1;
    write_refused = 1'b0;

    if (in_row) begin
      mapped     = sel_row_mode || sel_row_region;
      read_value = port_read_value;
    end else if (in_col) begin
      mapped     = sel_col_mode || sel_col_quanta;
      read_value = port_read_value;
    end else if (in_mark) begin
      read_value = port_read_value;
    end else begin
      case (s_apb_paddr)
        `MCQ_REG_ID: read_value = `MCQ_ID_VALUE;
        `MCQ_REG_PARAM: begin
          read_value[PARAM_PORTS_LSB+:PARAM_PORTS_W] = PORTS_VALUE[PARAM_PORTS_W-1:0];
          read_value[PARAM_DEPTH_LSB+:PARAM_DEPTH_W] = DEPTH_VALUE[PARAM_DEPTH_W-1:0];
        end
        `MCQ_REG_IN_ENABLE: read_value[NUM_PORTS-1:0] = in_enable_reg;
        `MCQ_REG_OUT_ENABLE: read_value[NUM_PORTS-1:0] = out_enable_reg;
        `MCQ_REG_HOL_TIMEOUT: read_value[`MCQ_TIMEOUT_W-1:0] = timeout_shadow_reg;
        `MCQ_REG_ROW_PENDING: read_value[NUM_PORTS-1:0] = row_pending_view;
        `MCQ_REG_COMMIT_ERROR: read_value[NUM_PORTS-1:0] = commit_error_reg;
        `MCQ_REG_DRAIN_STATUS: read_value[NUM_PORTS-1:0] = drain_status_view;
        `MCQ_REG_ROW_EPOCH: read_value[NUM_PORTS-1:0] = row_epoch_view;
        `MCQ_REG_GLOBAL_COMMIT, `MCQ_REG_COL_PENDING: read_value = {DATA_W{1'b0}};
        `MCQ_REG_GLOBAL_PENDING: read_value[`MCQ_GLOBAL_PENDING_GANG] = |gang_pending_reg;
        `MCQ_REG_GANG: read_value[GROUPS-1:0] = gang_shadow_reg;
        `MCQ_REG_PLANE_ID: begin
          read_value[`MCQ_PLANE_ID_LSB+:`MCQ_PLANE_ID_W] = plane_id_shadow_reg;
          read_value[`MCQ_PLANE_CHECK] = plane_check_shadow_reg;
        end
        `MCQ_REG_STAMP_CTRL: begin
          read_value[`MCQ_STAMP_SOURCE]    = stamp_source_shadow_reg;
          read_value[`MCQ_STAMP_RESIDENCE] = stamp_residence_shadow_reg;
        end
        `MCQ_REG_GANG_STATUS: begin
          read_value[`MCQ_GANG_STATUS_ACTIVE_LSB+:GROUPS]  = gang_active_reg;
          read_value[`MCQ_GANG_STATUS_PENDING_LSB+:GROUPS] = gang_pending_reg;
        end
        `MCQ_REG_ROW_COMMIT: write_refused = s_apb_pwrite && commit_go && !commit_in_range;
        `MCQ_REG_DRAIN_CTRL:
        write_refused = s_apb_pwrite && commit_go && !(commit_in_range && !commit_member);
        `MCQ_REG_COL_COMMIT:
        write_refused = s_apb_pwrite && commit_go && !(commit_in_range && commit_quanta_ok);
        default: mapped = 1'b0;
      endcase
    end

    if (!aligned) begin
      mapped = 1'b0;
    end
  end

  // Capture read data once per transfer
  // The capture normally lands in the setup phase, so pready is high in the
  // first access cycle. A transfer that begins while the core is still in
  // reset waits with pready low and is captured in the first cycle after it.
  // A forwarded transfer is sent to mcq_stats instead and completes in the
  // cycle of its acknowledge, two wait states after a setup phase.
  wire forward_lost_done = forward_lost_reg && s_apb_psel && s_apb_penable;
  wire forward_start = s_apb_psel && !captured_reg && !forward_pending_reg && forward &&
      !forward_lost_done;

  always @(posedge clk) begin
    if (rst) begin
      prdata_reg          <= {DATA_W{1'b0}};
      pslverr_reg         <= 1'b0;
      captured_reg        <= 1'b0;
      forward_pending_reg <= 1'b0;
    end else if (forward_pending_reg) begin
      forward_pending_reg <= !s_fwd_ack;
    end else if (forward_start) begin
      forward_pending_reg <= 1'b1;
    end else if (s_apb_psel && !captured_reg && !forward_lost_done) begin
      prdata_reg   <= s_apb_pwrite || !mapped ? {DATA_W{1'b0}} : read_value;
      pslverr_reg  <= !mapped || write_refused;
      captured_reg <= 1'b1;
    end else if (!s_apb_psel || s_apb_penable) begin
      captured_reg <= 1'b0;
    end
  end

  // Drop a forwarded access cut by a core reset
  // The reset clears mcq_stats with the access in flight, so the access is
  // lost. It completes in the second cycle of the reset without being sent
  // again. A setup phase seen during the reset starts a new transfer, which
  // is served normally.
  always @(posedge clk) begin
    if (rst) begin
      forward_lost_reg <= s_apb_psel && s_apb_penable && (forward_pending_reg || forward_lost_reg);
    end else begin
      forward_lost_reg <= 1'b0;
    end
  end

  wire forward_done = forward_pending_reg && s_fwd_ack;

  assign s_apb_prdata = forward_pending_reg ? s_fwd_rdata : prdata_reg;
  assign s_apb_pready = captured_reg || forward_done || forward_lost_done;
  assign s_apb_pslverr = pslverr_reg && captured_reg || forward_done && s_fwd_error;

  assign m_fwd_valid = forward_start && !rst;
  assign m_fwd_addr = s_apb_paddr;
  assign m_fwd_write = s_apb_pwrite;
  assign m_fwd_wdata = s_apb_pwdata;
  assign m_fwd_strb = s_apb_pstrb;

  // Protection attributes are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] unused_pprot = s_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the writes
  wire write = s_apb_psel && s_apb_penable && captured_reg && s_apb_pwrite && !pslverr_reg;
  wire [THR_W-1:0] write_threshold = s_apb_pwdata[`MCQ_COL_MODE_THR_LSB+:THR_W];
  wire write_in_enable = write && s_apb_paddr == `MCQ_REG_IN_ENABLE;
  wire write_out_enable = write && s_apb_paddr == `MCQ_REG_OUT_ENABLE;
  wire write_timeout = write && s_apb_paddr == `MCQ_REG_HOL_TIMEOUT;
  wire write_global_commit = write && s_apb_paddr == `MCQ_REG_GLOBAL_COMMIT && commit_go;
  wire write_row_commit = write && s_apb_paddr == `MCQ_REG_ROW_COMMIT && commit_go;
  wire write_col_commit = write && s_apb_paddr == `MCQ_REG_COL_COMMIT && commit_go;
  wire write_commit_error = write && s_apb_paddr == `MCQ_REG_COMMIT_ERROR;
  wire write_gang = write && s_apb_paddr == `MCQ_REG_GANG;
  wire write_plane_id = write && s_apb_paddr == `MCQ_REG_PLANE_ID;
  wire write_stamp_ctrl = write && s_apb_paddr == `MCQ_REG_STAMP_CTRL;

  wire write_drain_ctrl = write && s_apb_paddr == `MCQ_REG_DRAIN_CTRL && commit_go;

  // Pass drain commands to the drain controllers
  // The command leaves in the cycle of the write, so that a read of
  // DRAIN_STATUS after a go already shows the row's bit cleared.
  assign ctl_drain_go      = write_drain_ctrl;
  assign ctl_drain_row     = write_bits[`MCQ_DRAIN_INDEX_W-1:0];
  assign ctl_drain_discard = write_bits[`MCQ_DRAIN_DISCARD];
  assign ctl_drain_resume  = write_bits[`MCQ_DRAIN_RESUME];

  // Write the global registers
  always @(posedge clk) begin
    if (rst) begin
      in_enable_reg      <= {NUM_PORTS{1'b1}};
      out_enable_reg     <= {NUM_PORTS{1'b1}};
      timeout_shadow_reg <= {`MCQ_TIMEOUT_W{1'b0}};
      timeout_reg        <= {`MCQ_TIMEOUT_W{1'b0}};
    end else begin
      if (write_in_enable) begin
        in_enable_reg <= (in_enable_reg & ~write_mask[NUM_PORTS-1:0]) | write_bits[NUM_PORTS-1:0];
      end
      if (write_out_enable) begin
        out_enable_reg <= (out_enable_reg & ~write_mask[NUM_PORTS-1:0]) | write_bits[NUM_PORTS-1:0];
      end
      if (write_timeout) begin
        timeout_shadow_reg <= (timeout_shadow_reg & ~write_mask[`MCQ_TIMEOUT_W-1:0]) |
            write_bits[`MCQ_TIMEOUT_W-1:0];
      end
      if (write_global_commit) begin
        timeout_reg <= timeout_shadow_reg;
      end
    end
  end

  // Write the plane and stamp settings
  always @(posedge clk) begin
    if (rst) begin
      plane_id_shadow_reg        <= {`MCQ_PLANE_ID_W{1'b0}};
      plane_check_shadow_reg     <= 1'b0;
      stamp_source_shadow_reg    <= 1'b0;
      stamp_residence_shadow_reg <= 1'b0;
      plane_id_reg               <= {`MCQ_PLANE_ID_W{1'b0}};
      plane_check_reg            <= 1'b0;
      stamp_source_reg           <= 1'b0;
      stamp_residence_reg        <= 1'b0;
    end else begin
      if (write_plane_id) begin
        plane_id_shadow_reg <= (plane_id_shadow_reg &
            ~write_mask[`MCQ_PLANE_ID_LSB+:`MCQ_PLANE_ID_W]) |
            write_bits[`MCQ_PLANE_ID_LSB+:`MCQ_PLANE_ID_W];
      end
      if (write_plane_id && write_mask[`MCQ_PLANE_CHECK]) begin
        plane_check_shadow_reg <= s_apb_pwdata[`MCQ_PLANE_CHECK];
      end
      if (write_stamp_ctrl && write_mask[`MCQ_STAMP_SOURCE]) begin
        stamp_source_shadow_reg <= s_apb_pwdata[`MCQ_STAMP_SOURCE];
      end
      if (write_stamp_ctrl && write_mask[`MCQ_STAMP_RESIDENCE]) begin
        stamp_residence_shadow_reg <= s_apb_pwdata[`MCQ_STAMP_RESIDENCE];
      end
      if (write_global_commit) begin
        plane_id_reg        <= plane_id_shadow_reg;
        plane_check_reg     <= plane_check_shadow_reg;
        stamp_source_reg    <= stamp_source_shadow_reg;
        stamp_residence_reg <= stamp_residence_shadow_reg;
      end
    end
  end

  assign cfg_plane_id        = plane_id_reg;
  assign cfg_plane_check     = plane_check_reg;
  assign cfg_stamp_source    = stamp_source_reg;
  assign cfg_stamp_residence = stamp_residence_reg;

  // Find the group named by a drain command in its setup phase
  wire drain_setup = s_apb_psel && !captured_reg && s_apb_pwrite &&
      s_apb_paddr == `MCQ_REG_DRAIN_CTRL;
  reg [GROUPS-1:0] drain_setup_group;

  integer setup_port;

  always @* begin
    drain_setup_group = {GROUPS{1'b0}};
    for (setup_port = 0; setup_port < NUM_PORTS; setup_port = setup_port + 1) begin
      if (drain_setup && commit_index == setup_port[INDEX_W-1:0]) begin
        drain_setup_group[setup_port/LANES] = 1'b1;
      end
    end
  end

  // Switch gangs in two steps
  // A commit marks every group whose shadow bit differs from its state as
  // pending and blocks its ports in the header checks. mcq_contain switches a
  // pending group once the group is empty and every row uses the block. A
  // commit in the cycle of a switch is compared with the new state. A drain
  // command is checked against the gang state in its setup phase, so a
  // switch of the named row's group waits in that cycle, and the command
  // then stops the window that mcq_contain starts again.
  wire [GROUPS-1:0] gang_switch = ctl_gang_switch & gang_pending_reg & ~drain_setup_group;
  wire [GROUPS-1:0] gang_active_next = (gang_active_reg & ~gang_switch) |
      (gang_target_reg & gang_switch);

  always @(posedge clk) begin
    if (rst) begin
      gang_shadow_reg  <= {GROUPS{1'b0}};
      gang_target_reg  <= {GROUPS{1'b0}};
      gang_pending_reg <= {GROUPS{1'b0}};
      gang_active_reg  <= {GROUPS{1'b0}};
      gang_apply_reg   <= {GROUPS{1'b0}};
    end else begin
      if (write_gang) begin
        gang_shadow_reg <= (gang_shadow_reg & ~write_mask[GROUPS-1:0]) | write_bits[GROUPS-1:0];
      end
      if (write_global_commit) begin
        gang_target_reg  <= gang_shadow_reg;
        gang_pending_reg <= gang_shadow_reg ^ gang_active_next;
      end else begin
        gang_pending_reg <= gang_pending_reg & ~gang_switch;
      end
      gang_active_reg <= gang_active_next;
      gang_apply_reg  <= gang_switch;
    end
  end

  assign cfg_gang_active = gang_active_reg;
  assign cfg_gang_next   = gang_active_next;
  assign cfg_gang_block  = gang_pending_reg;

  // Per-row and per-column registers
  localparam MARK_STRIDE = `MCQ_MARK_THR_STRIDE;

  genvar port;
  genvar mark_class;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      localparam integer PORT_INDEX = port;
      localparam integer GROUP = port / LANES;
      localparam integer LEADER = GROUP * LANES;
      localparam IS_LEADER = port == LEADER;

      wire [REGION_W-1:0] region = row_region_shadow_reg[port*REGION_W+:REGION_W];
      wire [`MCQ_XP_USED_W+1:0] region_sum =
          {2'b00, region[0*`MCQ_ROW_REGION_SIZE_W+:`MCQ_ROW_REGION_SIZE_W]} +
          {2'b00, region[1*`MCQ_ROW_REGION_SIZE_W+:`MCQ_ROW_REGION_SIZE_W]} +
          {2'b00, region[2*`MCQ_ROW_REGION_SIZE_W+:`MCQ_ROW_REGION_SIZE_W]} +
          {2'b00, region[3*`MCQ_ROW_REGION_SIZE_W+:`MCQ_ROW_REGION_SIZE_W]};
      wire [`MCQ_MODE_W-1:0] row_mode = row_mode_shadow_reg[port*`MCQ_MODE_W+:`MCQ_MODE_W];
      wire [`MCQ_ROW_REGION_SIZE_W-1:0] size_0 = region[0*`MCQ_ROW_REGION_SIZE_W+:`MCQ_ROW_REGION_SIZE_W];
      wire [`MCQ_ROW_REGION_SIZE_W-1:0] size_1 = region[1*`MCQ_ROW_REGION_SIZE_W+:`MCQ_ROW_REGION_SIZE_W];
      wire [`MCQ_ROW_REGION_SIZE_W-1:0] size_2 = region[2*`MCQ_ROW_REGION_SIZE_W+:`MCQ_ROW_REGION_SIZE_W];
      wire [`MCQ_ROW_REGION_SIZE_W-1:0] size_3 = region[3*`MCQ_ROW_REGION_SIZE_W+:`MCQ_ROW_REGION_SIZE_W];
      wire use_two = row_mode == `MCQ_MODE_TWO || row_mode == `MCQ_MODE_FOUR;
      wire use_four = row_mode == `MCQ_MODE_FOUR;
      wire [`MCQ_CLASSES-1:0] class_size_ok = {
        use_four ? size_3 >= MIN_REGION : size_3 == 0,
        use_four ? size_2 >= MIN_REGION : size_2 == 0,
        use_two ? size_1 >= MIN_REGION : size_1 == 0,
        size_0 >= MIN_REGION
      };
      wire [`MCQ_XP_ADDR_W-1:0] base_1 = size_0[`MCQ_XP_ADDR_W-1:0];
      wire [`MCQ_XP_ADDR_W-1:0] base_2 = base_1 + size_1[`MCQ_XP_ADDR_W-1:0];
      wire [`MCQ_XP_ADDR_W-1:0] base_3 = base_2 + size_2[`MCQ_XP_ADDR_W-1:0];
      wire [THR_W-1:0] threshold = col_threshold_shadow_reg[port*THR_W+:THR_W];
      wire [QUANTA_W-1:0] quanta = col_quanta_shadow_reg[port*QUANTA_W+:QUANTA_W];
      wire [MARKS_W-1:0] mark_threshold = col_mark_threshold_shadow_reg[port*MARKS_W+:MARKS_W];

      wire row_hit = row_index == PORT_INDEX[ADDR_W-1:0];
      wire col_hit = col_index == PORT_INDEX[ADDR_W-1:0];
      wire mark_hit = mark_index == PORT_INDEX[ADDR_W-1:0];
      wire write_row_mode = write && sel_row_mode && row_hit;
      wire write_row_region = write && sel_row_region && row_hit;
      wire write_col_mode = write && sel_col_mode && col_hit;
      wire write_col_quanta = write && sel_col_quanta && col_hit;
      wire write_col_mark = write && in_mark && mark_hit;
      wire commit_this_row = write_row_commit && commit_index == PORT_INDEX[INDEX_W-1:0];
      wire commit_this_col = write_col_commit && commit_index == PORT_INDEX[INDEX_W-1:0];
      wire row_valid = row_check_ok_reg[port];
      wire commit_taken = commit_this_row && row_valid;
      wire drain_command = write_drain_ctrl && ctl_drain_row == PORT_INDEX[`MCQ_DRAIN_INDEX_W-1:0];
      wire member = gang_active_reg[GROUP] && !IS_LEADER;

      // Keep a member row's own drain state while ganged
      // The leader's drain covers the member rows, and the member's own
      // settings, epoch and pending commit wait for the gang to be split.
      // The split applies a member's pending commit, merged with one written
      // in that cycle, because the group is empty then. The epoch stays.
      wire drain_end = ctl_row_apply[port] && !drain_command && !member;
      wire split = member && !gang_active_next[GROUP];
      wire apply_commit = (drain_end || split) && (row_pending_reg[port] || commit_taken);
      wire apply_valid = apply_commit && row_check_ok_reg[port];

      assign gang_member[port] = member;

      assign col_quanta_ok[port] = quanta[1*`MCQ_QUANTUM_W+:`MCQ_QUANTUM_W] != 0 &&
          quanta[2*`MCQ_QUANTUM_W+:`MCQ_QUANTUM_W] != 0 &&
          quanta[3*`MCQ_QUANTUM_W+:`MCQ_QUANTUM_W] != 0;

      // Map the marking thresholds to their byte lanes
      wire [`MCQ_CLASSES*MARK_STRIDE-1:0] mark_lanes;
      wire [MARKS_W-1:0] mark_threshold_next;

      for (mark_class = 0; mark_class < `MCQ_CLASSES; mark_class = mark_class + 1) begin : g_mark
        localparam integer LANE_LSB = mark_class * MARK_STRIDE;

        wire [MARK_W-1:0] stored = mark_threshold[mark_class*MARK_W+:MARK_W];

        assign mark_lanes[LANE_LSB+:MARK_STRIDE] = {{MARK_STRIDE - MARK_W{1'b0}}, stored};
        assign mark_threshold_next[mark_class*MARK_W+:MARK_W] = write_mask[LANE_LSB] ?
            s_apb_pwdata[LANE_LSB+:MARK_W] : stored;
      end

      // Build the read words of this port
      reg [DATA_W-1:0] read_word;

      always @* begin
        read_word = {DATA_W{1'b0}};
        if (sel_row_mode && row_hit) begin
          read_word[`MCQ_MODE_W-1:0] = row_mode;
        end
        if (sel_row_region && row_hit) begin
          read_word[REGION_W-1:0] = region;
        end
        if (sel_col_mode && col_hit) begin
          read_word[`MCQ_COL_MODE_CT] = col_ct_shadow_reg[port];
          read_word[`MCQ_COL_MODE_THR_LSB+:THR_W] = threshold;
        end
        if (sel_col_quanta && col_hit) begin
          read_word[QUANTA_W-1:0] = quanta;
        end
        if (in_mark && mark_hit) begin
          read_word = mark_lanes;
          read_word[`MCQ_MARK_ENABLE] = col_mark_enable_shadow_reg[port];
        end
      end

      assign port_read[port*DATA_W+:DATA_W] = read_word;

      // Write the row shadow and check commits
      // A row commit is checked and then held pending, because row settings
      // only apply at the end of a row drain. A commit written in the cycle
      // of the drain end is merged into that end.
      always @(posedge clk) begin
        if (rst) begin
          row_mode_shadow_reg[port*`MCQ_MODE_W+:`MCQ_MODE_W] <= `MCQ_MODE_ONE;
          row_region_shadow_reg[port*REGION_W+:REGION_W]     <= RESET_REGION;
          row_check_ok_reg[port]                             <= 1'b1;
          row_pending_reg[port]                              <= 1'b0;
          commit_error_reg[port]                             <= 1'b0;
        end else begin
          if (write_row_mode) begin
            row_mode_shadow_reg[port*`MCQ_MODE_W+:`MCQ_MODE_W] <=
                (row_mode & ~write_mask[`MCQ_MODE_W-1:0]) | write_bits[`MCQ_MODE_W-1:0];
          end
          if (write_row_region) begin
            row_region_shadow_reg[port*REGION_W+:REGION_W] <= (region & ~write_mask[REGION_W-1:0]) |
                write_bits[REGION_W-1:0];
          end
          row_check_ok_reg[port] <= row_mode != 2'd3 && region_sum <= REGION_LIMIT
              && class_size_ok == {`MCQ_CLASSES{1'b1}};
          if (apply_commit) begin
            row_pending_reg[port] <= 1'b0;
          end else if (commit_taken) begin
            row_pending_reg[port] <= 1'b1;
          end
          if ((commit_this_row && !row_valid) || (apply_commit && !apply_valid)) begin
            commit_error_reg[port] <= 1'b1;
          end else if (write_commit_error && write_bits[port]) begin
            commit_error_reg[port] <= 1'b0;
          end
        end
      end

      // Write the column shadow and commit it
      always @(posedge clk) begin
        if (rst) begin
          col_ct_shadow_reg[port]                              <= 1'b0;
          col_threshold_shadow_reg[port*THR_W+:THR_W]          <= RESET_THRESHOLD;
          col_quanta_shadow_reg[port*QUANTA_W+:QUANTA_W]       <= {`MCQ_CLASSES{RESET_QUANTUM}};
          col_ct_reg[port]                                     <= 1'b0;
          col_threshold_reg[port*THR_W+:THR_W]                 <= RESET_THRESHOLD;
          col_quanta_reg[port*QUANTA_W+:QUANTA_W]              <= {`MCQ_CLASSES{RESET_QUANTUM}};
          col_mark_enable_shadow_reg[port]                     <= 1'b0;
          col_mark_threshold_shadow_reg[port*MARKS_W+:MARKS_W] <= {MARKS_W{1'b0}};
          col_mark_enable_reg[port]                            <= 1'b0;
          col_mark_threshold_reg[port*MARKS_W+:MARKS_W]        <= {MARKS_W{1'b0}};
        end else begin
          if (write_col_mode && write_mask[`MCQ_COL_MODE_CT]) begin
            col_ct_shadow_reg[port] <= s_apb_pwdata[`MCQ_COL_MODE_CT];
          end
          if (write_col_mode && write_mask[`MCQ_COL_MODE_THR_LSB]) begin
            col_threshold_shadow_reg[port*THR_W+:THR_W] <= write_threshold;
          end
          if (write_col_quanta) begin
            col_quanta_shadow_reg[port*QUANTA_W+:QUANTA_W] <= (quanta & ~write_mask[QUANTA_W-1:0]) |
                write_bits[QUANTA_W-1:0];
          end
          if (write_col_mark && write_mask[`MCQ_MARK_ENABLE]) begin
            col_mark_enable_shadow_reg[port] <= s_apb_pwdata[`MCQ_MARK_ENABLE];
          end
          if (write_col_mark) begin
            col_mark_threshold_shadow_reg[port*MARKS_W+:MARKS_W] <= mark_threshold_next;
          end
          if (commit_this_col) begin
            col_ct_reg[port]                              <= col_ct_shadow_reg[port];
            col_threshold_reg[port*THR_W+:THR_W]          <= threshold;
            col_quanta_reg[port*QUANTA_W+:QUANTA_W]       <= quanta;
            col_mark_enable_reg[port]                     <= col_mark_enable_shadow_reg[port];
            col_mark_threshold_reg[port*MARKS_W+:MARKS_W] <= mark_threshold;
          end
        end
      end

      // Stage the checked shadow with its bases
      // The check flag and the staged copy come from the same cycle, so a
      // shadow write just before the apply can never load unchecked values.
      always @(posedge clk) begin
        row_mode_staged_reg[port*`MCQ_MODE_W+:`MCQ_MODE_W] <= row_mode;
        row_size_staged_reg[port*SIZE_W+:SIZE_W] <= region;
        row_base_staged_reg[port*BASE_W+:BASE_W] <= {
          base_3, base_2, base_1, {`MCQ_XP_ADDR_W{1'b0}}
        };
      end

      // End the drain in one step
      // The settings, the epoch, the status bit and the apply pulse all change
      // on the same edge, so software never sees one without the others. A go
      // or resume written to the row in the cycle of the drain end cancels
      // that end, matching mcq_contain, which leaves the held state on the
      // same command. A shadow rewritten after its commit with values that
      // fail the checks is not applied and is reported in COMMIT_ERROR.
      always @(posedge clk) begin
        if (rst) begin
          row_mode_reg[port*`MCQ_MODE_W+:`MCQ_MODE_W] <= `MCQ_MODE_ONE;
          row_base_reg[port*BASE_W+:BASE_W]           <= {BASE_W{1'b0}};
          row_size_reg[port*SIZE_W+:SIZE_W]           <= RESET_SIZE;
          row_epoch_reg[port]                         <= 1'b0;
          row_apply_reg[port]                         <= 1'b0;
          drain_status_reg[port]                      <= 1'b0;
        end else begin
          row_apply_reg[port] <= drain_end;
          if (drain_end) begin
            row_epoch_reg[port]    <= !row_epoch_reg[port];
            drain_status_reg[port] <= 1'b1;
          end else if (drain_command) begin
            drain_status_reg[port] <= 1'b0;
          end
          if (apply_valid) begin
            row_mode_reg[port*`MCQ_MODE_W+:`MCQ_MODE_W] <=
                row_mode_staged_reg[port*`MCQ_MODE_W+:`MCQ_MODE_W];
            row_base_reg[port*BASE_W+:BASE_W] <= row_base_staged_reg[port*BASE_W+:BASE_W];
            row_size_reg[port*SIZE_W+:SIZE_W] <= row_size_staged_reg[port*SIZE_W+:SIZE_W];
          end
        end
      end
    end
  endgenerate

  assign cfg_hol_timeout = timeout_reg;

  // Let gang members follow their leader
  // Each member row and column takes the leader's applied settings and
  // enables while its group is active. A gang switch also applies the four
  // rows, so the crosspoints re-base onto the regions they now use.
  // The selected settings, enables and apply pulses are registered before
  // they fan out to the columns and ports, so every row and column sees them
  // one core cycle after the registers here change, all on one edge.
  reg [NUM_PORTS*`MCQ_MODE_W-1:0] row_mode_used_reg;
  reg [NUM_PORTS*BASE_W-1:0] row_base_used_reg;
  reg [NUM_PORTS*SIZE_W-1:0] row_size_used_reg;
  reg [NUM_PORTS-1:0] row_epoch_used_reg;
  reg [NUM_PORTS-1:0] row_apply_used_reg;
  reg [NUM_PORTS-1:0] col_ct_used_reg;
  reg [NUM_PORTS*THR_W-1:0] col_threshold_used_reg;
  reg [NUM_PORTS*QUANTA_W-1:0] col_quanta_used_reg;
  reg [NUM_PORTS-1:0] col_mark_enable_used_reg;
  reg [NUM_PORTS*MARKS_W-1:0] col_mark_threshold_used_reg;
  reg [NUM_PORTS-1:0] in_enable_used_reg;
  reg [NUM_PORTS-1:0] out_enable_used_reg;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_follow
      localparam integer GROUP = port / LANES;
      localparam integer LEADER = GROUP * LANES;

      wire member = gang_member[port];
      wire [`MCQ_MODE_W-1:0] own_mode = row_mode_reg[port*`MCQ_MODE_W+:`MCQ_MODE_W];
      wire [`MCQ_MODE_W-1:0] leader_mode = row_mode_reg[LEADER*`MCQ_MODE_W+:`MCQ_MODE_W];
      wire [BASE_W-1:0] own_base = row_base_reg[port*BASE_W+:BASE_W];
      wire [BASE_W-1:0] leader_base = row_base_reg[LEADER*BASE_W+:BASE_W];
      wire [SIZE_W-1:0] own_size = row_size_reg[port*SIZE_W+:SIZE_W];
      wire [SIZE_W-1:0] leader_size = row_size_reg[LEADER*SIZE_W+:SIZE_W];
      wire [THR_W-1:0] own_threshold = col_threshold_reg[port*THR_W+:THR_W];
      wire [THR_W-1:0] leader_threshold = col_threshold_reg[LEADER*THR_W+:THR_W];
      wire [QUANTA_W-1:0] own_quanta = col_quanta_reg[port*QUANTA_W+:QUANTA_W];
      wire [QUANTA_W-1:0] leader_quanta = col_quanta_reg[LEADER*QUANTA_W+:QUANTA_W];
      wire [MARKS_W-1:0] own_mark = col_mark_threshold_reg[port*MARKS_W+:MARKS_W];
      wire [MARKS_W-1:0] leader_mark = col_mark_threshold_reg[LEADER*MARKS_W+:MARKS_W];

      always @(posedge clk) begin
        if (rst) begin
          row_mode_used_reg[port*`MCQ_MODE_W+:`MCQ_MODE_W]   <= `MCQ_MODE_ONE;
          row_base_used_reg[port*BASE_W+:BASE_W]             <= {BASE_W{1'b0}};
          row_size_used_reg[port*SIZE_W+:SIZE_W]             <= RESET_SIZE;
          row_epoch_used_reg[port]                           <= 1'b0;
          row_apply_used_reg[port]                           <= 1'b0;
          col_ct_used_reg[port]                              <= 1'b0;
          col_threshold_used_reg[port*THR_W+:THR_W]          <= RESET_THRESHOLD;
          col_quanta_used_reg[port*QUANTA_W+:QUANTA_W]       <= {`MCQ_CLASSES{RESET_QUANTUM}};
          col_mark_enable_used_reg[port]                     <= 1'b0;
          col_mark_threshold_used_reg[port*MARKS_W+:MARKS_W] <= {MARKS_W{1'b0}};
          in_enable_used_reg[port]                           <= 1'b1;
          out_enable_used_reg[port]                          <= 1'b1;
        end else begin
          // Select the row settings
          row_mode_used_reg[port*`MCQ_MODE_W+:`MCQ_MODE_W] <= member ? leader_mode : own_mode;
          row_base_used_reg[port*BASE_W+:BASE_W] <= member ? leader_base : own_base;
          row_size_used_reg[port*SIZE_W+:SIZE_W] <= member ? leader_size : own_size;
          row_epoch_used_reg[port] <= member ? row_epoch_reg[LEADER] : row_epoch_reg[port];
          row_apply_used_reg[port] <= (member ? row_apply_reg[LEADER] : row_apply_reg[port]) ||
              gang_apply_reg[GROUP];

          // Select the column settings and the enables
          col_ct_used_reg[port] <= member ? col_ct_reg[LEADER] : col_ct_reg[port];
          col_threshold_used_reg[port*THR_W+:THR_W] <= member ? leader_threshold : own_threshold;
          col_quanta_used_reg[port*QUANTA_W+:QUANTA_W] <= member ? leader_quanta : own_quanta;
          col_mark_enable_used_reg[port] <= member ? col_mark_enable_reg[LEADER] :
              col_mark_enable_reg[port];
          col_mark_threshold_used_reg[port*MARKS_W+:MARKS_W] <= member ? leader_mark : own_mark;
          in_enable_used_reg[port] <= member ? in_enable_reg[LEADER] : in_enable_reg[port];
          out_enable_used_reg[port] <= member ? out_enable_reg[LEADER] : out_enable_reg[port];
        end
      end

      // Select the row status for reads
      assign row_pending_view[port] = member ? row_pending_reg[LEADER] : row_pending_reg[port];
      assign drain_status_view[port] = member ? drain_status_reg[LEADER] : drain_status_reg[port];
      assign row_epoch_view[port] = member ? row_epoch_reg[LEADER] : row_epoch_reg[port];
    end
  endgenerate

  assign cfg_row_mode = row_mode_used_reg;
  assign cfg_row_base = row_base_used_reg;
  assign cfg_row_size = row_size_used_reg;
  assign cfg_row_epoch = row_epoch_used_reg;
  assign cfg_row_apply = row_apply_used_reg;
  assign cfg_col_ct_enable = col_ct_used_reg;
  assign cfg_col_ct_threshold = col_threshold_used_reg;
  assign cfg_col_quanta = col_quanta_used_reg;
  assign cfg_col_mark_enable = col_mark_enable_used_reg;
  assign cfg_col_mark_threshold = col_mark_threshold_used_reg;
  assign cfg_in_enable = in_enable_used_reg;
  assign cfg_out_enable = out_enable_used_reg;

endmodule
