// Statistics, interrupts and error injection

`include "mcq_defs.vh"

module mcq_stats #(
    parameter NUM_PORTS = 32
) (
    input  wire                              clk,
    input  wire                              rst,
    input  wire                              s_fwd_valid,
    input  wire [       `MCQ_APB_ADDR_W-1:0] s_fwd_addr,
    input  wire                              s_fwd_write,
    input  wire [       `MCQ_APB_DATA_W-1:0] s_fwd_wdata,
    input  wire [     `MCQ_APB_DATA_W/8-1:0] s_fwd_strb,
    output wire                              m_fwd_ack,
    output wire [       `MCQ_APB_DATA_W-1:0] m_fwd_rdata,
    output wire                              m_fwd_error,
    input  wire [             NUM_PORTS-1:0] s_evt_packet_in,
    input  wire [NUM_PORTS*`MCQ_CLASS_W-1:0] s_evt_in_class,
    input  wire [  NUM_PORTS*`MCQ_LEN_W-1:0] s_evt_in_bytes,
    input  wire [             NUM_PORTS-1:0] s_evt_protocol,
    input  wire [             NUM_PORTS-1:0] s_evt_disabled,
    input  wire [             NUM_PORTS-1:0] s_evt_marked,
    input  wire [             NUM_PORTS-1:0] s_evt_link_loss,
    input  wire [             NUM_PORTS-1:0] s_evt_length,
    input  wire [             NUM_PORTS-1:0] s_evt_plane,
    input  wire [   NUM_PORTS*NUM_PORTS-1:0] s_evt_credit_viol,
    input  wire [   NUM_PORTS*NUM_PORTS-1:0] s_evt_desc_corr,
    input  wire [   NUM_PORTS*NUM_PORTS-1:0] s_evt_desc_uncorr,
    input  wire [             NUM_PORTS-1:0] s_evt_data_corr,
    input  wire [             NUM_PORTS-1:0] s_evt_data_uncorr,
    input  wire [             NUM_PORTS-1:0] s_evt_discard,
    input  wire [ NUM_PORTS*`MCQ_DISC_W-1:0] s_evt_discard_reason,
    input  wire [             NUM_PORTS-1:0] s_evt_packet_out,
    input  wire [NUM_PORTS*`MCQ_CLASS_W-1:0] s_evt_out_class,
    input  wire [  NUM_PORTS*`MCQ_LEN_W-1:0] s_evt_out_bytes,
    input  wire [             NUM_PORTS-1:0] s_evt_out_poisoned,
    input  wire [             NUM_PORTS-1:0] s_evt_res_valid,
    input  wire [NUM_PORTS*`MCQ_STAMP_W-1:0] s_evt_res_time,
    input  wire [             NUM_PORTS-1:0] s_evt_congested,
    input  wire [             NUM_PORTS-1:0] s_evt_drain_done,
    output wire [             NUM_PORTS-1:0] cfg_inject_arm,
    output wire [   `MCQ_INJECT_INDEX_W-1:0] cfg_inject_row,
    output wire [  `MCQ_INJECT_TARGET_W-1:0] cfg_inject_target,
    output wire [    `MCQ_INJECT_LANE_W-1:0] cfg_inject_lane,
    output wire                              cfg_inject_double,
    output wire                              cfg_inject_generation,
    input  wire [             NUM_PORTS-1:0] s_inject_done,
    output wire                              irq
);

  localparam DATA_W = `MCQ_APB_DATA_W;
  localparam ADDR_W = `MCQ_APB_ADDR_W;
  localparam STAT_W = `MCQ_STAT_W;
  localparam HIGH_W = `MCQ_BYTES_W - `MCQ_STAT_W;
  localparam INT_W = `MCQ_INT_W;
  localparam INDEX_W = `MCQ_INJECT_INDEX_W;
  localparam TARGET_W = `MCQ_INJECT_TARGET_W;
  localparam LANE_W = `MCQ_INJECT_LANE_W;
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam LEN_W = `MCQ_LEN_W;
  localparam DISC_W = `MCQ_DISC_W;
  localparam STAMP_W = `MCQ_STAMP_W;

  // Count widths: one row or column, then the whole switch
  localparam COUNT_W = width_of(NUM_PORTS);
  localparam TOTAL_W = width_of(NUM_PORTS * NUM_PORTS + NUM_PORTS);

  // Statistics window
  localparam integer STAT_SPAN_VALUE = NUM_PORTS * `MCQ_REG_STAT_STRIDE;
  localparam [ADDR_W-1:0] STAT_END = `MCQ_REG_STAT_BASE + STAT_SPAN_VALUE[ADDR_W-1:0];
  localparam integer PORTS_VALUE = NUM_PORTS;
  localparam [INDEX_W:0] PORT_LIMIT = PORTS_VALUE[INDEX_W:0];

  // Class block fields
  localparam [4:0] FIELD_IN_BYTES_LO = 5'h04;
  localparam [4:0] FIELD_IN_BYTES_HI = 5'h08;
  localparam [4:0] FIELD_OUT_BYTES_LO = 5'h10;
  localparam [4:0] FIELD_OUT_BYTES_HI = 5'h14;
  localparam [4:0] FIELD_FIRST_GAP = 5'h18;
  localparam [ADDR_W-1:0] STAT_BASE = `MCQ_REG_STAT_BASE;
  localparam [ADDR_W-1:0] STAT_LAST = `MCQ_REG_STAT_LAST;

  function automatic integer width_of;
    input integer value;
    integer remaining;
    begin
      width_of = 0;
      for (remaining = value; remaining > 0; remaining = remaining / 2) begin
        width_of = width_of + 1;
      end
    end
  endfunction

  // Register the events
  reg [NUM_PORTS-1:0] packet_in_reg;
  reg [NUM_PORTS*CLASS_W-1:0] in_class_reg;
  reg [NUM_PORTS*LEN_W-1:0] in_bytes_reg;
  reg [NUM_PORTS-1:0] protocol_reg;
  reg [NUM_PORTS-1:0] disabled_reg;
  reg [NUM_PORTS-1:0] marked_reg;
  reg [NUM_PORTS-1:0] link_loss_reg;
  reg [NUM_PORTS-1:0] length_reg;
  reg [NUM_PORTS-1:0] plane_reg;
  reg [NUM_PORTS*NUM_PORTS-1:0] credit_viol_reg;
  reg [NUM_PORTS*NUM_PORTS-1:0] desc_corr_reg;
  reg [NUM_PORTS*NUM_PORTS-1:0] desc_uncorr_reg;
  reg [NUM_PORTS-1:0] data_corr_reg;
  reg [NUM_PORTS-1:0] data_uncorr_reg;
  reg [NUM_PORTS-1:0] discard_reg;
  reg [NUM_PORTS*DISC_W-1:0] discard_reason_reg;
  reg [NUM_PORTS-1:0] packet_out_reg;
  reg [NUM_PORTS*CLASS_W-1:0] out_class_reg;
  reg [NUM_PORTS*LEN_W-1:0] out_bytes_reg;
  reg [NUM_PORTS-1:0] out_poisoned_reg;
  reg [NUM_PORTS-1:0] res_valid_reg;
  reg [NUM_PORTS*STAMP_W-1:0] res_time_reg;
  reg [NUM_PORTS-1:0] congested_reg;
  reg [NUM_PORTS-1:0] drain_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      packet_in_reg    <= {NUM_PORTS{1'b0}};
      protocol_reg     <= {NUM_PORTS{1'b0}};
      disabled_reg     <= {NUM_PORTS{1'b0}};
      marked_reg       <= {NUM_PORTS{1'b0}};
      link_loss_reg    <= {NUM_PORTS{1'b0}};
      length_reg       <= {NUM_PORTS{1'b0}};
      plane_reg        <= {NUM_PORTS{1'b0}};
      credit_viol_reg  <= {NUM_PORTS * NUM_PORTS{1'b0}};
      desc_corr_reg    <= {NUM_PORTS * NUM_PORTS{1'b0}};
      desc_uncorr_reg  <= {NUM_PORTS * NUM_PORTS{1'b0}};
      data_corr_reg    <= {NUM_PORTS{1'b0}};
      data_uncorr_reg  <= {NUM_PORTS{1'b0}};
      discard_reg      <= {NUM_PORTS{1'b0}};
      packet_out_reg   <= {NUM_PORTS{1'b0}};
      out_poisoned_reg <= {NUM_PORTS{1'b0}};
      res_valid_reg    <= {NUM_PORTS{1'b0}};
      congested_reg    <= {NUM_PORTS{1'b0}};
      drain_done_reg   <= {NUM_PORTS{1'b0}};
    end else begin
      packet_in_reg    <= s_evt_packet_in;
      protocol_reg     <= s_evt_protocol;
      disabled_reg     <= s_evt_disabled;
      marked_reg       <= s_evt_marked;
      link_loss_reg    <= s_evt_link_loss;
      length_reg       <= s_evt_length;
      plane_reg        <= s_evt_plane;
      credit_viol_reg  <= s_evt_credit_viol;
      desc_corr_reg    <= s_evt_desc_corr;
      desc_uncorr_reg  <= s_evt_desc_uncorr;
      data_corr_reg    <= s_evt_data_corr;
      data_uncorr_reg  <= s_evt_data_uncorr;
      discard_reg      <= s_evt_discard;
      packet_out_reg   <= s_evt_packet_out;
      out_poisoned_reg <= s_evt_out_poisoned;
      res_valid_reg    <= s_evt_res_valid;
      congested_reg    <= s_evt_congested;
      drain_done_reg   <= s_evt_drain_done;
    end
  end

  always @(posedge clk) begin
    in_class_reg       <= s_evt_in_class;
    in_bytes_reg       <= s_evt_in_bytes;
    discard_reason_reg <= s_evt_discard_reason;
    out_class_reg      <= s_evt_out_class;
    out_bytes_reg      <= s_evt_out_bytes;
    res_time_reg       <= s_evt_res_time;
  end

  // Decode the forwarded access
  reg request_valid_reg;
  reg [ADDR_W-1:0] request_addr_reg;
  reg request_write_reg;
  reg [DATA_W-1:0] request_wdata_reg;
  reg [DATA_W/8-1:0] request_strb_reg;

  always @(posedge clk) begin
    if (rst) begin
      request_valid_reg <= 1'b0;
    end else begin
      request_valid_reg <= s_fwd_valid;
    end
  end

  always @(posedge clk) begin
    if (s_fwd_valid) begin
      request_addr_reg  <= s_fwd_addr;
      request_write_reg <= s_fwd_write;
      request_wdata_reg <= s_fwd_wdata;
      request_strb_reg  <= s_fwd_strb;
    end
  end

  wire [ADDR_W-9:0] read_port = request_addr_reg[ADDR_W-1:8] - STAT_BASE[ADDR_W-1:8];
  wire [7:0] field_offset = request_addr_reg[7:0];
  wire class_block = !field_offset[7];
  wire [4:0] class_field = field_offset[4:0];

  wire aligned = request_addr_reg[1:0] == 2'b00;
  wire in_port = request_addr_reg >= `MCQ_REG_STAT_BASE && request_addr_reg < STAT_END;
  wire field_mapped = class_block ? class_field < FIELD_FIRST_GAP : field_offset <= STAT_LAST[7:0];
  wire sel_port = in_port && field_mapped;
  wire sel_high = class_block && (class_field == FIELD_IN_BYTES_HI ||
      class_field == FIELD_OUT_BYTES_HI);
  wire sel_low = class_block && (class_field == FIELD_IN_BYTES_LO ||
      class_field == FIELD_OUT_BYTES_LO);

  wire sel_int_status = request_addr_reg == `MCQ_REG_INT_STATUS;
  wire sel_int_enable = request_addr_reg == `MCQ_REG_INT_ENABLE;
  wire sel_int_set = request_addr_reg == `MCQ_REG_INT_SET;
  wire sel_inject = request_addr_reg == `MCQ_REG_ECC_INJECT;
  wire sel_ecc_corr = request_addr_reg == `MCQ_REG_ECC_CORR;
  wire sel_ecc_uncorr = request_addr_reg == `MCQ_REG_ECC_UNCORR;
  wire sel_credit_viol = request_addr_reg == `MCQ_REG_CREDIT_VIOL;
  wire sel_proto = request_addr_reg == `MCQ_REG_PROTO_ERRORS;
  wire sel_local = sel_int_status || sel_int_enable || sel_int_set || sel_inject ||
      sel_ecc_corr || sel_ecc_uncorr || sel_credit_viol || sel_proto;

  // Expand the byte strobes
  wire [DATA_W-1:0] write_mask;

  genvar byte_lane;

  generate
    for (byte_lane = 0; byte_lane < DATA_W / 8; byte_lane = byte_lane + 1) begin : g_strobe
      assign write_mask[byte_lane*8+:8] = {8{request_strb_reg[byte_lane]}};
    end
  endgenerate

  wire [DATA_W-1:0] write_bits = request_wdata_reg & write_mask;

  // Merge an ECC_INJECT write and check it
  reg [INDEX_W-1:0] inject_row_reg;
  reg [INDEX_W-1:0] inject_column_reg;
  reg [TARGET_W-1:0] inject_target_reg;
  reg [LANE_W-1:0] inject_lane_reg;
  reg inject_double_reg;
  reg inject_arm_reg;

  wire [DATA_W-1:0] inject_value;

  assign inject_value[`MCQ_INJECT_ROW_LSB+:INDEX_W] = inject_row_reg;
  assign inject_value[`MCQ_INJECT_COL_LSB+:INDEX_W] = inject_column_reg;
  assign inject_value[`MCQ_INJECT_TARGET_LSB+:TARGET_W] = inject_target_reg;
  assign inject_value[`MCQ_INJECT_LANE_LSB+:LANE_W] = inject_lane_reg;
  assign inject_value[`MCQ_INJECT_DOUBLE] = inject_double_reg;
  assign inject_value[`MCQ_INJECT_ARM] = inject_arm_reg;
  assign inject_value[`MCQ_INJECT_COL_LSB-1:`MCQ_INJECT_ROW_LSB+INDEX_W] = {
    `MCQ_INJECT_COL_LSB - `MCQ_INJECT_ROW_LSB - INDEX_W{1'b0}
  };
  assign inject_value[`MCQ_INJECT_TARGET_LSB-1:`MCQ_INJECT_COL_LSB+INDEX_W] = {
    `MCQ_INJECT_TARGET_LSB - `MCQ_INJECT_COL_LSB - INDEX_W{1'b0}
  };
  assign inject_value[`MCQ_INJECT_LANE_LSB-1:`MCQ_INJECT_TARGET_LSB+TARGET_W] = {
    `MCQ_INJECT_LANE_LSB - `MCQ_INJECT_TARGET_LSB - TARGET_W{1'b0}
  };
  assign inject_value[`MCQ_INJECT_DOUBLE-1:`MCQ_INJECT_LANE_LSB+LANE_W] = {
    `MCQ_INJECT_DOUBLE - `MCQ_INJECT_LANE_LSB - LANE_W{1'b0}
  };
  assign inject_value[`MCQ_INJECT_ARM-1:`MCQ_INJECT_DOUBLE+1] = {
    `MCQ_INJECT_ARM - `MCQ_INJECT_DOUBLE - 1{1'b0}
  };

  // Reserved bits of the merged value are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] inject_merged = (inject_value & ~write_mask) | write_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INDEX_W-1:0] merged_row = inject_merged[`MCQ_INJECT_ROW_LSB+:INDEX_W];
  wire [INDEX_W-1:0] merged_column = inject_merged[`MCQ_INJECT_COL_LSB+:INDEX_W];
  wire [TARGET_W-1:0] merged_target = inject_merged[`MCQ_INJECT_TARGET_LSB+:TARGET_W];
  wire merged_arm = inject_merged[`MCQ_INJECT_ARM];
  wire merged_valid = merged_target != 2'd3 && {1'b0, merged_row} < PORT_LIMIT &&
      {1'b0, merged_column} < PORT_LIMIT;
  wire inject_refused = request_write_reg && sel_inject && merged_arm && !merged_valid;

  wire request_error = !aligned || !(sel_local || sel_port) || inject_refused;
  wire request_write = request_valid_reg && request_write_reg && !request_error;
  wire request_read = request_valid_reg && !request_write_reg && !request_error;

  // Apply the writes
  wire write_int_status = request_write && sel_int_status && request_strb_reg[0];
  wire write_int_enable = request_write && sel_int_enable && request_strb_reg[0];
  wire write_int_set = request_write && sel_int_set && request_strb_reg[0];
  wire write_inject = request_write && sel_inject;

  // Update ECC_INJECT and decode the armed column
  // Every write that leaves the arm set toggles the generation, so the
  // crosspoint takes it as a new arming even if its column stays armed.
  // The crosspoints see a write two cycles after it, through the column's
  // copy, and report a corruption one cycle after it is made, so a done
  // pulse in either of the two cycles after a write belongs to the earlier
  // setting. Ignore those pulses to keep the new arm.
  reg [NUM_PORTS-1:0] column_arm_reg;
  reg inject_generation_reg;
  reg [1:0] inject_written_reg;

  wire inject_done = |s_inject_done && inject_written_reg == 2'b00;
  wire arm_next = write_inject ? merged_arm : inject_arm_reg && !inject_done;
  wire [INDEX_W-1:0] column_next = write_inject ? merged_column : inject_column_reg;

  integer column;

  always @(posedge clk) begin
    if (rst) begin
      inject_row_reg        <= {INDEX_W{1'b0}};
      inject_column_reg     <= {INDEX_W{1'b0}};
      inject_target_reg     <= {TARGET_W{1'b0}};
      inject_lane_reg       <= {LANE_W{1'b0}};
      inject_double_reg     <= 1'b0;
      inject_arm_reg        <= 1'b0;
      inject_generation_reg <= 1'b0;
      inject_written_reg    <= 2'b00;
      column_arm_reg        <= {NUM_PORTS{1'b0}};
    end else begin
      if (write_inject) begin
        inject_row_reg    <= merged_row;
        inject_column_reg <= merged_column;
        inject_target_reg <= merged_target;
        inject_lane_reg   <= inject_merged[`MCQ_INJECT_LANE_LSB+:LANE_W];
        inject_double_reg <= inject_merged[`MCQ_INJECT_DOUBLE];
      end
      if (write_inject && merged_arm) begin
        inject_generation_reg <= !inject_generation_reg;
      end
      inject_written_reg <= {inject_written_reg[0], write_inject};
      inject_arm_reg <= arm_next;
      for (column = 0; column < NUM_PORTS; column = column + 1) begin
        column_arm_reg[column] <= arm_next && column_next == column[INDEX_W-1:0];
      end
    end
  end

  assign cfg_inject_arm    = column_arm_reg;
  assign cfg_inject_row    = inject_row_reg;
  assign cfg_inject_target = inject_target_reg;
  assign cfg_inject_lane   = inject_lane_reg;
  assign cfg_inject_double = inject_double_reg;
  assign cfg_inject_generation = inject_generation_reg;

  // Raise the interrupt causes
  // An event in the cycle of a clearing write keeps its bit set.
  reg [INT_W-1:0] int_status_reg;
  reg [INT_W-1:0] int_enable_reg;
  reg irq_reg;

  wire [INT_W-1:0] int_cause;
  wire [INT_W-1:0] int_bits = write_bits[INT_W-1:0];
  wire [INT_W-1:0] int_clear = write_int_status ? int_bits : {INT_W{1'b0}};
  wire [INT_W-1:0] int_set = write_int_set ? int_bits : {INT_W{1'b0}};

  reg timeout_discard;

  integer discard_column;

  always @* begin
    timeout_discard = 1'b0;
    for (discard_column = 0; discard_column < NUM_PORTS; discard_column = discard_column + 1) begin
      if (discard_reg[discard_column] &&
          discard_reason_reg[discard_column*DISC_W+:DISC_W] == `MCQ_DISC_TIMEOUT) begin
        timeout_discard = 1'b1;
      end
    end
  end

  assign int_cause[`MCQ_INT_PROTOCOL]    = |protocol_reg;
  assign int_cause[`MCQ_INT_CREDIT_VIOL] = |credit_viol_reg;
  assign int_cause[`MCQ_INT_DESC_UNCORR] = |desc_uncorr_reg;
  assign int_cause[`MCQ_INT_DATA_UNCORR] = |data_uncorr_reg;
  assign int_cause[`MCQ_INT_CORRECTED]   = |desc_corr_reg || |data_corr_reg;
  assign int_cause[`MCQ_INT_DRAIN_DONE]  = |drain_done_reg;
  assign int_cause[`MCQ_INT_TIMEOUT]     = timeout_discard;
  assign int_cause[`MCQ_INT_LINK_LOSS]   = |link_loss_reg;

  always @(posedge clk) begin
    if (rst) begin
      int_status_reg <= {INT_W{1'b0}};
      int_enable_reg <= {INT_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      int_status_reg <= (int_status_reg & ~int_clear) | int_cause | int_set;
      if (write_int_enable) begin
        int_enable_reg <= int_bits;
      end
      irq_reg <= |(int_status_reg & int_enable_reg);
    end
  end

  assign irq = irq_reg;

  // Count the events of each row and column
  wire [NUM_PORTS*COUNT_W-1:0] row_credit_viol;
  wire [NUM_PORTS*COUNT_W-1:0] column_desc_corr;
  wire [NUM_PORTS*COUNT_W-1:0] column_desc_uncorr;

  genvar port;
  genvar other;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_sum
      wire [NUM_PORTS-1:0] row_bits;

      // Gather row port's bit from every column
      for (other = 0; other < NUM_PORTS; other = other + 1) begin : g_column
        assign row_bits[other] = credit_viol_reg[other*NUM_PORTS+port];
      end

      mcq_stats_sum #(
          .COUNT(NUM_PORTS),
          .IN_W (1),
          .OUT_W(COUNT_W)
      ) u_row_credit_viol (
          .clk     (clk),
          .rst     (rst),
          .s_values(row_bits),
          .m_sum   (row_credit_viol[port*COUNT_W+:COUNT_W])
      );

      mcq_stats_sum #(
          .COUNT(NUM_PORTS),
          .IN_W (1),
          .OUT_W(COUNT_W)
      ) u_column_desc_corr (
          .clk     (clk),
          .rst     (rst),
          .s_values(desc_corr_reg[port*NUM_PORTS+:NUM_PORTS]),
          .m_sum   (column_desc_corr[port*COUNT_W+:COUNT_W])
      );

      mcq_stats_sum #(
          .COUNT(NUM_PORTS),
          .IN_W (1),
          .OUT_W(COUNT_W)
      ) u_column_desc_uncorr (
          .clk     (clk),
          .rst     (rst),
          .s_values(desc_uncorr_reg[port*NUM_PORTS+:NUM_PORTS]),
          .m_sum   (column_desc_uncorr[port*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  // Add the switch-wide increments
  // The data word events join the descriptor counts of their column two
  // cycles earlier than those counts. The order does not matter to a counter.
  wire [2*NUM_PORTS*COUNT_W-1:0] corr_values;
  wire [2*NUM_PORTS*COUNT_W-1:0] uncorr_values;
  wire [TOTAL_W-1:0] corr_step;
  wire [TOTAL_W-1:0] uncorr_step;
  wire [TOTAL_W-1:0] credit_viol_step;
  wire [COUNT_W-1:0] proto_step;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_ecc_values
      assign corr_values[port*COUNT_W+:COUNT_W] = column_desc_corr[port*COUNT_W+:COUNT_W];
      assign uncorr_values[port*COUNT_W+:COUNT_W] = column_desc_uncorr[port*COUNT_W+:COUNT_W];
      assign corr_values[(NUM_PORTS+port)*COUNT_W+:COUNT_W] = {
        {COUNT_W - 1{1'b0}}, data_corr_reg[port]
      };
      assign uncorr_values[(NUM_PORTS+port)*COUNT_W+:COUNT_W] = {
        {COUNT_W - 1{1'b0}}, data_uncorr_reg[port]
      };
    end
  endgenerate

  mcq_stats_sum #(
      .COUNT(2 * NUM_PORTS),
      .IN_W (COUNT_W),
      .OUT_W(TOTAL_W)
  ) u_corr (
      .clk     (clk),
      .rst     (rst),
      .s_values(corr_values),
      .m_sum   (corr_step)
  );

  mcq_stats_sum #(
      .COUNT(2 * NUM_PORTS),
      .IN_W (COUNT_W),
      .OUT_W(TOTAL_W)
  ) u_uncorr (
      .clk     (clk),
      .rst     (rst),
      .s_values(uncorr_values),
      .m_sum   (uncorr_step)
  );

  mcq_stats_sum #(
      .COUNT(NUM_PORTS),
      .IN_W (COUNT_W),
      .OUT_W(TOTAL_W)
  ) u_credit_viol (
      .clk     (clk),
      .rst     (rst),
      .s_values(row_credit_viol),
      .m_sum   (credit_viol_step)
  );

  mcq_stats_sum #(
      .COUNT(NUM_PORTS),
      .IN_W (1),
      .OUT_W(COUNT_W)
  ) u_proto (
      .clk     (clk),
      .rst     (rst),
      .s_values(protocol_reg),
      .m_sum   (proto_step)
  );

  // Keep the switch-wide counters
  reg [STAT_W-1:0] ecc_corr_reg;
  reg [STAT_W-1:0] ecc_uncorr_reg;
  reg [STAT_W-1:0] credit_viol_total_reg;
  reg [STAT_W-1:0] proto_total_reg;

  always @(posedge clk) begin
    if (rst) begin
      ecc_corr_reg          <= {STAT_W{1'b0}};
      ecc_uncorr_reg        <= {STAT_W{1'b0}};
      credit_viol_total_reg <= {STAT_W{1'b0}};
      proto_total_reg       <= {STAT_W{1'b0}};
    end else begin
      ecc_corr_reg <= ecc_corr_reg + {{STAT_W - TOTAL_W{1'b0}}, corr_step};
      ecc_uncorr_reg <= ecc_uncorr_reg + {{STAT_W - TOTAL_W{1'b0}}, uncorr_step};
      credit_viol_total_reg <= credit_viol_total_reg + {{STAT_W - TOTAL_W{1'b0}}, credit_viol_step};
      proto_total_reg <= proto_total_reg + {{STAT_W - COUNT_W{1'b0}}, proto_step};
    end
  end

  // Place the counters of every port
  wire [NUM_PORTS*DATA_W-1:0] port_read_data;
  wire [NUM_PORTS*HIGH_W-1:0] port_read_high;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      localparam integer PORT_INDEX = port;

      wire port_read = request_read && sel_port && read_port == PORT_INDEX[ADDR_W-9:0];

      mcq_stats_port #(
          .COUNT_W(COUNT_W)
      ) u_port (
          .clk                (clk),
          .rst                (rst),
          .s_in_valid         (packet_in_reg[port]),
          .s_in_class         (in_class_reg[port*CLASS_W+:CLASS_W]),
          .s_in_bytes         (in_bytes_reg[port*LEN_W+:LEN_W]),
          .s_protocol         (protocol_reg[port]),
          .s_disabled         (disabled_reg[port]),
          .s_marked           (marked_reg[port]),
          .s_link_loss        (link_loss_reg[port]),
          .s_length           (length_reg[port]),
          .s_plane            (plane_reg[port]),
          .s_credit_viol_count(row_credit_viol[port*COUNT_W+:COUNT_W]),
          .s_out_valid        (packet_out_reg[port]),
          .s_out_class        (out_class_reg[port*CLASS_W+:CLASS_W]),
          .s_out_bytes        (out_bytes_reg[port*LEN_W+:LEN_W]),
          .s_out_poisoned     (out_poisoned_reg[port]),
          .s_discard          (discard_reg[port]),
          .s_discard_reason   (discard_reason_reg[port*DISC_W+:DISC_W]),
          .s_data_corr        (data_corr_reg[port]),
          .s_data_uncorr      (data_uncorr_reg[port]),
          .s_desc_corr_count  (column_desc_corr[port*COUNT_W+:COUNT_W]),
          .s_desc_uncorr_count(column_desc_uncorr[port*COUNT_W+:COUNT_W]),
          .s_res_valid        (res_valid_reg[port]),
          .s_res_time         (res_time_reg[port*STAMP_W+:STAMP_W]),
          .s_congested        (congested_reg[port]),
          .s_read             (port_read),
          .s_read_offset      (field_offset),
          .m_read_data        (port_read_data[port*DATA_W+:DATA_W]),
          .m_read_high        (port_read_high[port*HIGH_W+:HIGH_W])
      );
    end
  endgenerate

  // Read the local registers
  reg [DATA_W-1:0] local_value;

  always @* begin
    local_value = {DATA_W{1'b0}};
    if (sel_int_status) begin
      local_value[INT_W-1:0] = int_status_reg;
    end
    if (sel_int_enable) begin
      local_value[INT_W-1:0] = int_enable_reg;
    end
    if (sel_inject) begin
      local_value = inject_value;
    end
    if (sel_ecc_corr) begin
      local_value = ecc_corr_reg;
    end
    if (sel_ecc_uncorr) begin
      local_value = ecc_uncorr_reg;
    end
    if (sel_credit_viol) begin
      local_value = credit_viol_total_reg;
    end
    if (sel_proto) begin
      local_value = proto_total_reg;
    end
  end

  reg stage_valid_reg;
  reg stage_error_reg;
  reg stage_high_reg;
  reg stage_low_reg;
  reg [DATA_W-1:0] stage_local_reg;

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= 1'b0;
      stage_error_reg <= 1'b0;
      stage_high_reg  <= 1'b0;
      stage_low_reg   <= 1'b0;
      stage_local_reg <= {DATA_W{1'b0}};
    end else begin
      stage_valid_reg <= request_valid_reg;
      stage_error_reg <= request_error;
      stage_high_reg  <= request_read && sel_port && sel_high;
      stage_low_reg   <= request_read && sel_port && sel_low;
      stage_local_reg <= request_read && sel_local ? local_value : {DATA_W{1'b0}};
    end
  end

  // Merge the port words and return the acknowledge
  // A low byte-counter word latches its high bits here for the next high read.
  reg [DATA_W-1:0] port_data;
  reg [HIGH_W-1:0] port_high;

  integer read_index;

  always @* begin
    port_data = {DATA_W{1'b0}};
    port_high = {HIGH_W{1'b0}};
    for (read_index = 0; read_index < NUM_PORTS; read_index = read_index + 1) begin
      port_data = port_data | port_read_data[read_index*DATA_W+:DATA_W];
      port_high = port_high | port_read_high[read_index*HIGH_W+:HIGH_W];
    end
  end

  reg [HIGH_W-1:0] latch_reg;
  reg ack_reg;
  reg ack_error_reg;
  reg [DATA_W-1:0] ack_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      latch_reg     <= {HIGH_W{1'b0}};
      ack_reg       <= 1'b0;
      ack_error_reg <= 1'b0;
      ack_data_reg  <= {DATA_W{1'b0}};
    end else begin
      if (stage_low_reg) begin
        latch_reg <= port_high;
      end
      ack_reg <= stage_valid_reg;
      ack_error_reg <= stage_valid_reg && stage_error_reg;
      ack_data_reg  <= stage_local_reg | port_data |
          (stage_high_reg ? {{DATA_W - HIGH_W{1'b0}}, latch_reg} : {DATA_W{1'b0}});
    end
  end

  assign m_fwd_ack   = ack_reg;
  assign m_fwd_rdata = ack_data_reg;
  assign m_fwd_error = ack_error_reg;

endmodule
