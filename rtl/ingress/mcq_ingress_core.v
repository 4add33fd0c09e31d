// Ingress core side

`include "mcq_defs.vh"

module mcq_ingress_core #(
    parameter NUM_PORTS = 32
) (
    input  wire                    core_clk,
    input  wire                    core_rst,
    input  wire [ `MCQ_MODE_W-1:0] cfg_mode,
    input  wire [   NUM_PORTS-1:0] cfg_out_enable,
    input  wire                    cfg_in_enable,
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
    output wire [`MCQ_STAMP_W-1:0] m_row_stamp,
    output wire                    m_evt_protocol,
    output wire                    m_evt_marked,
    output wire                    m_evt_link_loss,
    output wire                    m_evt_length,
    output wire                    m_evt_packet_in,
    output wire [`MCQ_CLASS_W-1:0] m_evt_in_class,
    output wire [  `MCQ_LEN_W-1:0] m_evt_in_bytes,
    output wire                    m_evt_disabled,
    output wire                    m_idle
);

  // Size the length arithmetic
  // Valid lengths fit in LEN_W bits, so word and unit counts are taken from
  // the low bits once the full field has passed the range check.
  localparam UNIT_BYTES = 4;
  localparam LEN_W = $clog2(`MCQ_MAX_BYTES + 1);
  localparam WORD_SHIFT = $clog2(`MCQ_WORD_BYTES);
  localparam UNIT_SHIFT = $clog2(UNIT_BYTES);
  localparam [`MCQ_HDR_MASK_W-1:0] PORT_BITS = {`MCQ_HDR_MASK_W{1'b1}} >> (`MCQ_HDR_MASK_W - NUM_PORTS);
  localparam ROW_FLAG_W = 4;
  localparam ROW_W = ROW_FLAG_W + `MCQ_CODE_W + NUM_PORTS + `MCQ_CLASS_W + `MCQ_WORDS_W + `MCQ_UNITS_W + `MCQ_STAMP_W;

  // Pop stage and header evaluation
  reg                        in_valid_reg;
  reg  [    `MCQ_WORD_W-1:0] in_data_reg;
  reg                        in_last_reg;
  reg                        in_user_reg;
  reg  [    `MCQ_KIND_W-1:0] in_kind_reg;

  // Header fields
  wire [`MCQ_HDR_MASK_W-1:0] hdr_mask;
  wire [ `MCQ_HDR_LEN_W-1:0] hdr_len;
  wire [   `MCQ_CLASS_W-1:0] hdr_class;
  wire [ `MCQ_HDR_CRC_W-1:0] hdr_crc;
  wire [     `MCQ_CRC_W-1:0] crc_calc;

  // The low bits of the rounded sums are remainders and stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          LEN_W-1:0] len_words_sum;
  wire [          LEN_W-1:0] len_units_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [   `MCQ_WORDS_W-1:0] hdr_words;
  wire [   `MCQ_UNITS_W-1:0] hdr_units;
  reg  [     `MCQ_CLASS_W:0] class_count;
  wire                       hdr_drop;
  wire                       hdr_mark;
  reg                        hdr_drop_reg;
  reg                        hdr_mark_reg;
  reg  [   `MCQ_WORDS_W-1:0] hdr_words_reg;
  reg  [   `MCQ_UNITS_W-1:0] hdr_units_reg;
  wire [      NUM_PORTS-1:0] in_mask;
  wire [   `MCQ_CLASS_W-1:0] in_class;
  wire [     `MCQ_LEN_W-1:0] in_len;

  // Packet state
  reg                        open_reg;
  reg                        open_next;
  reg                        drop_reg;
  reg                        drop_next;
  reg  [   `MCQ_WORDS_W-1:0] beats_reg;
  reg  [   `MCQ_WORDS_W-1:0] beats_next;
  reg  [      NUM_PORTS-1:0] pkt_mask_reg;
  reg  [   `MCQ_CLASS_W-1:0] pkt_class_reg;
  reg  [   `MCQ_WORDS_W-1:0] pkt_words_reg;
  reg  [   `MCQ_UNITS_W-1:0] pkt_units_reg;
  reg                        pkt_mark_reg;
  reg                        pkt_error_reg;
  reg                        pkt_error_next;
  reg  [   `MCQ_STAMP_W-1:0] stamp_reg;

  // Check stage outputs
  wire                       is_word;
  wire                       is_marker;
  wire                       start;
  wire                       start_disabled;
  wire                       start_kept;
  wire                       close_disabled;
  wire                       cont;
  wire                       skip;
  wire [   `MCQ_WORDS_W-1:0] beat_count;
  wire [   `MCQ_WORDS_W-1:0] cur_words;
  wire                       at_declared;
  reg                        emit;
  reg                        emit_last;
  reg                        emit_error;
  reg                        length_error;
  wire [    `MCQ_WORD_W-1:0] emit_data;
  wire [    `MCQ_CODE_W-1:0] code;

  reg                        out_valid_reg;
  reg                        out_first_reg;
  reg                        out_last_reg;
  reg  [    `MCQ_CODE_W-1:0] out_code_reg;
  reg  [      NUM_PORTS-1:0] out_mask_reg;
  reg  [   `MCQ_CLASS_W-1:0] out_class_reg;
  reg  [   `MCQ_WORDS_W-1:0] out_words_reg;
  reg  [   `MCQ_UNITS_W-1:0] out_units_reg;
  reg                        out_mark_reg;
  reg                        out_error_reg;
  reg  [   `MCQ_STAMP_W-1:0] out_stamp_reg;

  reg                        evt_protocol_reg;
  reg                        evt_marked_reg;
  reg                        evt_link_loss_reg;
  reg                        evt_length_reg;
  reg                        evt_packet_in_reg;
  reg  [   `MCQ_CLASS_W-1:0] evt_in_class_reg;
  reg  [     `MCQ_LEN_W-1:0] evt_in_bytes_reg;
  reg                        evt_disabled_reg;

  // Row bus occupancy
  reg  [`MCQ_ROW_STAGES-1:0] row_busy_reg;
  reg                        idle_reg;

  wire [          ROW_W-1:0] row_in;
  wire [          ROW_W-1:0] row_out;

  genvar lane;

  // Pop one entry per cycle
  assign s_fifo_ready = !s_fifo_empty;

  always @(posedge core_clk) begin
    if (core_rst) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= !s_fifo_empty;
    end
  end

  always @(posedge core_clk) begin
    in_data_reg <= s_fifo_data;
    in_last_reg <= s_fifo_last;
    in_user_reg <= s_fifo_user;
    in_kind_reg <= s_fifo_kind;
  end

  // Evaluate the header of every entry
  // The CRC and range checks run in the pop stage so that the check stage
  // holds only the framing decision.
  assign hdr_mask  = s_fifo_data[`MCQ_HDR_MASK_LSB+:`MCQ_HDR_MASK_W];
  assign hdr_len   = s_fifo_data[`MCQ_HDR_LEN_LSB+:`MCQ_HDR_LEN_W];
  assign hdr_class = s_fifo_data[`MCQ_HDR_CLASS_LSB+:`MCQ_HDR_CLASS_W];
  assign hdr_crc   = s_fifo_data[`MCQ_HDR_CRC_LSB+:`MCQ_HDR_CRC_W];

  mcq_crc16 #(
      .DATA_W(`MCQ_HDR_CHECKED_W)
  ) u_crc16 (
      .data(s_fifo_data[`MCQ_HDR_CHECKED_W-1:0]),
      .crc (crc_calc)
  );

  // Round the length up to words and units
  assign len_words_sum = hdr_len[LEN_W-1:0] + (`MCQ_WORD_BYTES - 1);
  assign len_units_sum = hdr_len[LEN_W-1:0] + (UNIT_BYTES - 1);
  assign hdr_words     = len_words_sum[WORD_SHIFT+:`MCQ_WORDS_W];
  assign hdr_units     = len_units_sum[UNIT_SHIFT+:`MCQ_UNITS_W];

  // Count the classes of the row mode
  // The reserved mode value is treated as one class.
  always @* begin
    case (cfg_mode)
      `MCQ_MODE_TWO:  class_count = 2;
      `MCQ_MODE_FOUR: class_count = `MCQ_CLASSES;
      default:        class_count = 1;
    endcase
  end

  // Check the header
  assign hdr_drop = (crc_calc != hdr_crc)
      || ({1'b0, hdr_class} >= class_count)
      || (hdr_len == {`MCQ_HDR_LEN_W{1'b0}})
      || (hdr_len > `MCQ_MAX_BYTES)
      || (hdr_mask == {`MCQ_HDR_MASK_W{1'b0}})
      || ((hdr_mask & ~PORT_BITS) != {`MCQ_HDR_MASK_W{1'b0}});

  assign hdr_mark = (hdr_len[UNIT_SHIFT-1:0] != {UNIT_SHIFT{1'b0}})
      || (hdr_len < `MCQ_MIN_BYTES)
      || ((hdr_mask[NUM_PORTS-1:0] & ~cfg_out_enable) != {NUM_PORTS{1'b0}});

  always @(posedge core_clk) begin
    hdr_drop_reg  <= hdr_drop;
    hdr_mark_reg  <= hdr_mark;
    hdr_words_reg <= hdr_words;
    hdr_units_reg <= hdr_units;
  end

  assign in_mask = in_data_reg[`MCQ_HDR_MASK_LSB+:NUM_PORTS];
  assign in_class = in_data_reg[`MCQ_HDR_CLASS_LSB+:`MCQ_HDR_CLASS_W];
  assign in_len = in_data_reg[`MCQ_HDR_LEN_LSB+:`MCQ_HDR_LEN_W];

  // Classify the entry
  assign is_word = in_valid_reg && in_kind_reg == `MCQ_KIND_WORD;
  assign is_marker = in_valid_reg && in_kind_reg == `MCQ_KIND_TRUNCATE;
  assign start = is_word && !open_reg && !drop_reg;
  assign start_disabled = start && !cfg_in_enable;
  assign start_kept = start && cfg_in_enable && !hdr_drop_reg;
  assign cont = is_word && open_reg;
  assign close_disabled = cont && !cfg_in_enable;
  assign skip = is_word && drop_reg;
  assign beat_count = start ? {{(`MCQ_WORDS_W - 1) {1'b0}}, 1'b1} : beats_reg + 1'b1;
  assign cur_words = start ? hdr_words_reg : pkt_words_reg;
  assign at_declared = beat_count == cur_words;

  // Frame the packet against its declared words
  // A word that reaches the declared count closes the packet even without
  // tlast, and the words after it are discarded up to tlast.
  always @* begin
    emit           = 1'b0;
    emit_last      = 1'b0;
    emit_error     = pkt_error_reg;
    length_error   = 1'b0;
    open_next      = open_reg;
    drop_next      = drop_reg;
    beats_next     = beats_reg;
    pkt_error_next = pkt_error_reg;

    if (is_marker) begin
      emit       = open_reg;
      emit_last  = 1'b1;
      emit_error = 1'b1;
      open_next  = 1'b0;
      drop_next  = 1'b0;
    end else if (close_disabled) begin
      emit       = 1'b1;
      emit_last  = 1'b1;
      emit_error = 1'b1;
      open_next  = 1'b0;
      drop_next  = !in_last_reg;
    end else if (start_kept || cont) begin
      length_error   = in_last_reg != at_declared;
      emit           = 1'b1;
      emit_last      = in_last_reg || at_declared;
      emit_error     = (cont && pkt_error_reg) || in_user_reg || length_error;
      open_next      = !emit_last;
      drop_next      = at_declared && !in_last_reg;
      beats_next     = beat_count;
      pkt_error_next = emit_error;
    end else if (start || skip) begin
      drop_next = !in_last_reg;
    end
  end

  // Encode the four lanes
  // A filler word carries zero data, whose code word is also zero. An input
  // disable turns the next word of an open packet into such a filler.
  assign emit_data = (is_marker || close_disabled) ? {`MCQ_WORD_W{1'b0}} : in_data_reg;

  generate
    for (lane = 0; lane < `MCQ_LANES; lane = lane + 1) begin : g_lane
      mcq_secded_enc u_enc (
          .data(emit_data[lane*`MCQ_LANE_W+:`MCQ_LANE_W]),
          .code(code[lane*`MCQ_LANE_CODE_W+:`MCQ_LANE_CODE_W])
      );
    end
  endgenerate

  // Register packet state
  always @(posedge core_clk) begin
    if (core_rst) begin
      open_reg      <= 1'b0;
      drop_reg      <= 1'b0;
      beats_reg     <= {`MCQ_WORDS_W{1'b0}};
      pkt_error_reg <= 1'b0;
      stamp_reg     <= {`MCQ_STAMP_W{1'b0}};
    end else begin
      open_reg      <= open_next;
      drop_reg      <= drop_next;
      beats_reg     <= beats_next;
      pkt_error_reg <= pkt_error_next;
      stamp_reg     <= stamp_reg + 1'b1;
    end
  end

  always @(posedge core_clk) begin
    if (core_rst) begin
      pkt_mask_reg  <= {NUM_PORTS{1'b0}};
      pkt_class_reg <= {`MCQ_CLASS_W{1'b0}};
      pkt_words_reg <= {`MCQ_WORDS_W{1'b0}};
      pkt_units_reg <= {`MCQ_UNITS_W{1'b0}};
      pkt_mark_reg  <= 1'b0;
    end else if (start_kept) begin
      pkt_mask_reg  <= in_mask;
      pkt_class_reg <= in_class;
      pkt_words_reg <= hdr_words_reg;
      pkt_units_reg <= hdr_units_reg;
      pkt_mark_reg  <= hdr_mark_reg;
    end
  end

  // Register the check stage
  always @(posedge core_clk) begin
    if (core_rst) begin
      out_valid_reg     <= 1'b0;
      evt_protocol_reg  <= 1'b0;
      evt_marked_reg    <= 1'b0;
      evt_link_loss_reg <= 1'b0;
      evt_length_reg    <= 1'b0;
      evt_packet_in_reg <= 1'b0;
      evt_disabled_reg  <= 1'b0;
    end else begin
      out_valid_reg     <= emit;
      evt_protocol_reg  <= start && cfg_in_enable && hdr_drop_reg;
      evt_marked_reg    <= start_kept && hdr_mark_reg;
      evt_link_loss_reg <= (is_marker && open_reg) || close_disabled;
      evt_length_reg    <= length_error;
      evt_packet_in_reg <= start_kept;
      evt_disabled_reg  <= start_disabled;
    end
  end

  always @(posedge core_clk) begin
    evt_in_class_reg <= in_class;
    evt_in_bytes_reg <= in_len;
  end

  // Track the row bus stages
  // The shift register mirrors the valid bits of the row pipeline, so the
  // idle flag covers every word that has left the check stage.
  always @(posedge core_clk) begin
    if (core_rst) begin
      row_busy_reg <= {`MCQ_ROW_STAGES{1'b0}};
      idle_reg     <= 1'b0;
    end else begin
      row_busy_reg <= {row_busy_reg[`MCQ_ROW_STAGES-2:0], out_valid_reg};
      idle_reg     <= s_fifo_empty && !in_valid_reg && !open_reg && !drop_reg && !out_valid_reg
          && row_busy_reg == {`MCQ_ROW_STAGES{1'b0}};
    end
  end

  always @(posedge core_clk) begin
    out_first_reg <= start;
    out_last_reg  <= emit_last;
    out_code_reg  <= code;
    out_error_reg <= emit_error;
    out_stamp_reg <= stamp_reg;
    if (start) begin
      out_mask_reg  <= in_mask;
      out_class_reg <= in_class;
      out_words_reg <= hdr_words_reg;
      out_units_reg <= hdr_units_reg;
      out_mark_reg  <= hdr_mark_reg;
    end else begin
      out_mask_reg  <= pkt_mask_reg;
      out_class_reg <= pkt_class_reg;
      out_words_reg <= pkt_words_reg;
      out_units_reg <= pkt_units_reg;
      out_mark_reg  <= pkt_mark_reg;
    end
  end

  // Pipeline the row bus
  assign row_in = {
    out_first_reg,
    out_last_reg,
    out_code_reg,
    out_mask_reg,
    out_class_reg,
    out_words_reg,
    out_units_reg,
    out_mark_reg,
    out_error_reg,
    out_stamp_reg
  };

  mcq_pipe #(
      .WIDTH (ROW_W),
      .STAGES(`MCQ_ROW_STAGES)
  ) u_row_pipe (
      .clk    (core_clk),
      .rst    (core_rst),
      .s_valid(out_valid_reg),
      .s_data (row_in),
      .m_valid(m_row_valid),
      .m_data (row_out)
  );

  assign {m_row_first,
          m_row_last,
          m_row_data,
          m_row_mask,
          m_row_class,
          m_row_words,
          m_row_units,
          m_row_mark,
          m_row_error,
          m_row_stamp} = row_out;

  // Drive the events
  assign m_evt_protocol = evt_protocol_reg;
  assign m_evt_marked = evt_marked_reg;
  assign m_evt_link_loss = evt_link_loss_reg;
  assign m_evt_length = evt_length_reg;
  assign m_evt_packet_in = evt_packet_in_reg;
  assign m_evt_in_class = evt_in_class_reg;
  assign m_evt_in_bytes = evt_in_bytes_reg;
  assign m_evt_disabled = evt_disabled_reg;
  assign m_idle = idle_reg;

endmodule
