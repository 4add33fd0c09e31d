// Ingress core side

`include "mcq_defs.vh"

module mcq_ingress_core #(
    parameter NUM_PORTS = 32
) (
    input  wire                       core_clk,
    input  wire                       core_rst,
    input  wire [    `MCQ_MODE_W-1:0] cfg_mode,
    input  wire [      NUM_PORTS-1:0] cfg_out_enable,
    input  wire                       cfg_in_enable,
    input  wire                       cfg_row_gang,
    input  wire [                1:0] cfg_lane,
    input  wire [    NUM_PORTS/4-1:0] cfg_gang_active,
    input  wire [    NUM_PORTS/4-1:0] cfg_gang_block,
    input  wire [`MCQ_PLANE_ID_W-1:0] cfg_plane_id,
    input  wire                       cfg_plane_check,
    input  wire                       cfg_stamp_residence,
    output wire                       m_gang_ack,
    output wire                       s_fifo_ready,
    input  wire                       s_fifo_empty,
    input  wire [    `MCQ_WORD_W-1:0] s_fifo_data,
    input  wire                       s_fifo_last,
    input  wire                       s_fifo_user,
    input  wire [    `MCQ_KIND_W-1:0] s_fifo_kind,
    output wire                       m_row_valid,
    output wire                       m_row_first,
    output wire                       m_row_last,
    output wire                       m_row_beat_first,
    output wire                       m_row_beat_last,
    output wire [   `MCQ_WORDS_W-1:0] m_row_beats,
    output wire [    `MCQ_CODE_W-1:0] m_row_data,
    output wire [      NUM_PORTS-1:0] m_row_mask,
    output wire [   `MCQ_CLASS_W-1:0] m_row_class,
    output wire [   `MCQ_WORDS_W-1:0] m_row_words,
    output wire [   `MCQ_UNITS_W-1:0] m_row_units,
    output wire                       m_row_mark,
    output wire                       m_row_error,
    output wire [    `MCQ_TIME_W-1:0] m_row_stamp,
    output wire                       m_row_stamped,
    output wire                       m_evt_protocol,
    output wire                       m_evt_marked,
    output wire                       m_evt_link_loss,
    output wire                       m_evt_length,
    output wire                       m_evt_packet_in,
    output wire [   `MCQ_CLASS_W-1:0] m_evt_in_class,
    output wire [     `MCQ_LEN_W-1:0] m_evt_in_bytes,
    output wire                       m_evt_disabled,
    output wire                       m_evt_plane,
    output wire                       m_idle,
    output wire                       m_gang_ready,
    output wire                       m_gang_seen,
    output wire                       m_gang_start,
    output wire                       m_gang_error,
    output wire                       m_gang_loss,
    output wire                       m_gang_length,
    output wire                       m_gang_enable,
    output wire                       m_gang_drop,
    output wire                       m_gang_mark,
    output wire [      NUM_PORTS-1:0] m_gang_mask,
    output wire [   `MCQ_CLASS_W-1:0] m_gang_class,
    output wire [   `MCQ_WORDS_W-1:0] m_gang_words,
    output wire [   `MCQ_UNITS_W-1:0] m_gang_units,
    output wire [   `MCQ_WORDS_W-1:0] m_gang_beats,
    output wire                       m_gang_stamped,
    input  wire [                3:0] s_gang_ready,
    input  wire [                3:0] s_gang_seen,
    input  wire [                3:0] s_gang_error,
    input  wire [                3:0] s_gang_loss,
    input  wire [                3:0] s_gang_length,
    input  wire                       s_gang_start,
    input  wire                       s_gang_enable,
    input  wire                       s_gang_drop,
    input  wire                       s_gang_mark,
    input  wire [      NUM_PORTS-1:0] s_gang_mask,
    input  wire [   `MCQ_CLASS_W-1:0] s_gang_class,
    input  wire [   `MCQ_WORDS_W-1:0] s_gang_words,
    input  wire [   `MCQ_UNITS_W-1:0] s_gang_units,
    input  wire [   `MCQ_WORDS_W-1:0] s_gang_beats,
    input  wire                       s_gang_stamped
);

  // Size the length arithmetic
  // Valid lengths fit in LEN_W bits, so word and unit counts are taken from
  // the low bits once the full field has passed the range check.
  localparam UNIT_BYTES = 4;
  localparam GANG_LANES = 4;
  localparam GROUPS = NUM_PORTS / GANG_LANES;
  localparam BEAT_BYTES = GANG_LANES * `MCQ_WORD_BYTES;
  localparam LEN_W = $clog2(`MCQ_MAX_BYTES + 1);
  localparam WORD_SHIFT = $clog2(`MCQ_WORD_BYTES);
  localparam UNIT_SHIFT = $clog2(UNIT_BYTES);
  localparam BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam LANE_W = $clog2(GANG_LANES);
  localparam [`MCQ_HDR_MASK_W-1:0] PORT_BITS = {`MCQ_HDR_MASK_W{1'b1}} >> (`MCQ_HDR_MASK_W - NUM_PORTS);
  localparam ROW_FLAG_W = 7;
  localparam ROW_W = ROW_FLAG_W + `MCQ_CODE_W + NUM_PORTS + `MCQ_CLASS_W + 2 * `MCQ_WORDS_W + `MCQ_UNITS_W + `MCQ_TIME_W;

  // Spread the gang outputs of a mask over their lanes
  // Port columns keep their bit. An active output gang named by bit 4m takes
  // the word on column 4m+lane, and with pads also on the lanes above it.
  function automatic [NUM_PORTS-1:0] lane_mask;
    input [NUM_PORTS-1:0] mask;
    input [GROUPS-1:0] active;
    input [LANE_W-1:0] word_lane;
    input pads;
    integer group;
    integer member;
    begin
      lane_mask = mask;
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (active[group]) begin
          for (member = 0; member < GANG_LANES; member = member + 1) begin
            lane_mask[group*GANG_LANES+member] = mask[group*GANG_LANES]
                && (member[LANE_W-1:0] == word_lane || (pads && member[LANE_W-1:0] > word_lane));
          end
        end
      end
    end
  endfunction

  // Pop stage and header evaluation
  reg                         in_valid_reg;
  reg  [     `MCQ_WORD_W-1:0] in_data_reg;
  reg                         in_last_reg;
  reg                         in_user_reg;
  reg  [     `MCQ_KIND_W-1:0] in_kind_reg;

  // Header fields
  wire [ `MCQ_HDR_MASK_W-1:0] hdr_mask;
  wire [  `MCQ_HDR_LEN_W-1:0] hdr_len;
  wire [    `MCQ_CLASS_W-1:0] hdr_class;
  wire [  `MCQ_HDR_CRC_W-1:0] hdr_crc;
  wire [`MCQ_HDR_PLANE_W-1:0] hdr_plane;
  wire [      `MCQ_CRC_W-1:0] crc_calc;

  // The low bits of the rounded sums are remainders and stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           LEN_W-1:0] len_words_sum;
  wire [           LEN_W-1:0] len_units_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  wire [           LEN_W-1:0] len_beats_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [    `MCQ_WORDS_W-1:0] hdr_words;
  wire [    `MCQ_UNITS_W-1:0] hdr_units;
  wire [    `MCQ_WORDS_W-1:0] hdr_beats;
  reg  [      `MCQ_CLASS_W:0] class_count;
  reg  [       NUM_PORTS-1:0] reject_bits;
  wire                        hdr_drop;
  wire                        hdr_mark;
  wire                        hdr_load;
  wire                        hdr_plane_bad;
  wire                        hdr_plane_drop;
  reg                         hdr_drop_reg;
  reg                         hdr_plane_reg;
  reg                         hdr_mark_reg;
  reg                         hdr_enable_reg;
  reg                         hdr_stamped_reg;
  reg  [    `MCQ_WORDS_W-1:0] hdr_words_reg;
  reg  [    `MCQ_UNITS_W-1:0] hdr_units_reg;
  reg  [    `MCQ_WORDS_W-1:0] hdr_beats_reg;

  // Gang block vector of the header checks
  reg  [          GROUPS-1:0] block_reg;
  wire [          GROUPS-1:0] block_next;
  wire                        block_take;
  reg  [ `MCQ_PLANE_ID_W-1:0] plane_id_reg;
  wire [ `MCQ_PLANE_ID_W-1:0] plane_id_next;
  reg                         plane_check_reg;
  wire                        plane_check_next;
  reg                         residence_reg;
  wire                        residence_next;
  reg                         ack_reg;
  reg                         enable_reg;
  wire [       NUM_PORTS-1:0] in_mask;
  wire [    `MCQ_CLASS_W-1:0] in_class;
  wire [      `MCQ_LEN_W-1:0] in_len;

  // Packet state
  reg                         open_reg;
  reg                         open_next;
  reg                         drop_reg;
  reg                         drop_next;
  reg  [    `MCQ_WORDS_W-1:0] beats_reg;
  reg  [    `MCQ_WORDS_W-1:0] beats_next;
  reg  [       NUM_PORTS-1:0] pkt_mask_reg;
  reg  [    `MCQ_CLASS_W-1:0] pkt_class_reg;
  reg  [    `MCQ_WORDS_W-1:0] pkt_words_reg;
  reg  [    `MCQ_UNITS_W-1:0] pkt_units_reg;
  reg  [    `MCQ_WORDS_W-1:0] pkt_beats_reg;
  reg                         pkt_mark_reg;
  reg                         pkt_error_reg;
  reg                         pkt_error_next;
  reg                         pkt_stamped_reg;
  reg  [     `MCQ_TIME_W-1:0] time_reg;

  // Check stage outputs
  wire                        is_word;
  wire                        is_marker;
  wire                        start;
  wire                        start_disabled;
  wire                        start_kept;
  wire                        close_disabled;
  wire                        cont;
  wire                        skip;
  wire [    `MCQ_WORDS_W-1:0] beat_count;
  wire [    `MCQ_WORDS_W-1:0] cur_words;
  wire                        at_declared;
  reg                         emit;
  reg                         emit_last;
  reg                         emit_error;
  reg                         length_error;
  wire                        emit_filler;
  wire [     `MCQ_WORD_W-1:0] emit_data;
  wire [     `MCQ_CODE_W-1:0] code;

  // Word position of a port packet, for gang outputs
  wire [    `MCQ_WORDS_W-1:0] word_index;
  wire [    `MCQ_WORDS_W-1:0] word_beat;
  wire [    `MCQ_WORDS_W-1:0] cur_beats;
  wire                        word_beat_first;
  wire                        word_beat_last;

  // Gang lane
  wire                        gang_fifo_ready;
  wire [     `MCQ_WORD_W-1:0] gang_head_data;
  wire                        gang_take;
  wire                        gang_emit;
  wire                        gang_first;
  wire                        gang_last;
  wire                        gang_fill;
  wire                        gang_error;
  wire [       NUM_PORTS-1:0] gang_mask;
  wire [    `MCQ_CLASS_W-1:0] gang_class;
  wire [    `MCQ_WORDS_W-1:0] gang_words;
  wire [    `MCQ_UNITS_W-1:0] gang_units;
  wire [    `MCQ_WORDS_W-1:0] gang_beats;
  wire                        gang_mark;
  wire                        gang_stamped;
  wire                        gang_evt_protocol;
  wire                        gang_evt_marked;
  wire                        gang_evt_link_loss;
  wire                        gang_evt_length;
  wire                        gang_evt_packet_in;
  wire                        gang_evt_disabled;
  wire                        gang_evt_plane;
  wire                        gang_idle;

  reg                         out_valid_reg;
  reg                         out_first_reg;
  reg                         out_last_reg;
  reg                         out_beat_first_reg;
  reg                         out_beat_last_reg;
  reg  [    `MCQ_WORDS_W-1:0] out_beats_reg;
  reg  [     `MCQ_CODE_W-1:0] out_code_reg;
  reg  [       NUM_PORTS-1:0] out_mask_reg;
  reg  [    `MCQ_CLASS_W-1:0] out_class_reg;
  reg  [    `MCQ_WORDS_W-1:0] out_words_reg;
  reg  [    `MCQ_UNITS_W-1:0] out_units_reg;
  reg                         out_mark_reg;
  reg                         out_error_reg;
  reg  [     `MCQ_TIME_W-1:0] out_stamp_reg;
  reg                         out_stamped_reg;

  reg                         evt_protocol_reg;
  reg                         evt_marked_reg;
  reg                         evt_link_loss_reg;
  reg                         evt_length_reg;
  reg                         evt_packet_in_reg;
  reg  [    `MCQ_CLASS_W-1:0] evt_in_class_reg;
  reg  [      `MCQ_LEN_W-1:0] evt_in_bytes_reg;
  reg                         evt_disabled_reg;
  reg                         evt_plane_reg;

  // Row bus occupancy
  reg  [ `MCQ_ROW_STAGES-1:0] row_busy_reg;
  reg                         idle_reg;

  wire [           ROW_W-1:0] row_in;
  wire [           ROW_W-1:0] row_out;

  genvar lane;

  // Pop one entry per cycle
  // A gang lane pops through its head register instead, in step with the
  // other lanes, and hands each word of a beat to the check stage.
  assign s_fifo_ready = cfg_row_gang ? gang_fifo_ready : !s_fifo_empty;

  always @(posedge core_clk) begin
    if (core_rst) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= !cfg_row_gang && !s_fifo_empty;
    end
  end

  always @(posedge core_clk) begin
    in_data_reg <= cfg_row_gang ? gang_head_data : s_fifo_data;
    in_last_reg <= s_fifo_last;
    in_user_reg <= s_fifo_user;
    in_kind_reg <= s_fifo_kind;
  end

  // Step the lanes of a gang
  mcq_ingress_gang #(
      .NUM_PORTS(NUM_PORTS)
  ) u_gang (
      .core_clk       (core_clk),
      .core_rst       (core_rst),
      .cfg_row_gang   (cfg_row_gang),
      .cfg_leader     (cfg_lane == {LANE_W{1'b0}}),
      .cfg_in_enable  (enable_reg),
      .s_fifo_ready   (gang_fifo_ready),
      .s_fifo_empty   (s_fifo_empty),
      .s_fifo_data    (s_fifo_data),
      .s_fifo_last    (s_fifo_last),
      .s_fifo_user    (s_fifo_user),
      .s_fifo_kind    (s_fifo_kind),
      .m_head_data    (gang_head_data),
      .m_take         (gang_take),
      .m_gang_ready   (m_gang_ready),
      .m_gang_seen    (m_gang_seen),
      .m_gang_start   (m_gang_start),
      .m_gang_error   (m_gang_error),
      .m_gang_loss    (m_gang_loss),
      .m_gang_length  (m_gang_length),
      .s_gang_ready   (s_gang_ready),
      .s_gang_seen    (s_gang_seen),
      .s_gang_error   (s_gang_error),
      .s_gang_loss    (s_gang_loss),
      .s_gang_length  (s_gang_length),
      .s_gang_start   (s_gang_start),
      .s_gang_enable  (s_gang_enable),
      .s_gang_drop    (s_gang_drop),
      .s_gang_mark    (s_gang_mark),
      .s_gang_mask    (s_gang_mask),
      .s_gang_class   (s_gang_class),
      .s_gang_words   (s_gang_words),
      .s_gang_units   (s_gang_units),
      .s_gang_beats   (s_gang_beats),
      .s_gang_stamped (s_gang_stamped),
      .s_head_plane   (hdr_plane_reg),
      .m_emit         (gang_emit),
      .m_first        (gang_first),
      .m_last         (gang_last),
      .m_fill         (gang_fill),
      .m_error        (gang_error),
      .m_mask         (gang_mask),
      .m_class        (gang_class),
      .m_words        (gang_words),
      .m_units        (gang_units),
      .m_beats        (gang_beats),
      .m_mark         (gang_mark),
      .m_stamped      (gang_stamped),
      .m_evt_protocol (gang_evt_protocol),
      .m_evt_marked   (gang_evt_marked),
      .m_evt_link_loss(gang_evt_link_loss),
      .m_evt_length   (gang_evt_length),
      .m_evt_packet_in(gang_evt_packet_in),
      .m_evt_disabled (gang_evt_disabled),
      .m_evt_plane    (gang_evt_plane),
      .m_idle         (gang_idle)
  );

  // Evaluate the header of every entry
  // The CRC and range checks run in the pop stage so that the check stage
  // holds only the framing decision.
  assign hdr_mask  = s_fifo_data[`MCQ_HDR_MASK_LSB+:`MCQ_HDR_MASK_W];
  assign hdr_len   = s_fifo_data[`MCQ_HDR_LEN_LSB+:`MCQ_HDR_LEN_W];
  assign hdr_class = s_fifo_data[`MCQ_HDR_CLASS_LSB+:`MCQ_HDR_CLASS_W];
  assign hdr_crc   = s_fifo_data[`MCQ_HDR_CRC_LSB+:`MCQ_HDR_CRC_W];
  assign hdr_plane = s_fifo_data[`MCQ_HDR_PLANE_LSB+:`MCQ_HDR_PLANE_W];

  mcq_crc16 #(
      .DATA_W(`MCQ_HDR_CHECKED_W)
  ) u_crc16 (
      .data(s_fifo_data[`MCQ_HDR_CHECKED_W-1:0]),
      .crc (crc_calc)
  );

  // Round the length up to words, units and gang beats
  assign len_words_sum = hdr_len[LEN_W-1:0] + (`MCQ_WORD_BYTES - 1);
  assign len_units_sum = hdr_len[LEN_W-1:0] + (UNIT_BYTES - 1);
  assign len_beats_sum = hdr_len[LEN_W-1:0] + (BEAT_BYTES - 1);
  assign hdr_words = len_words_sum[WORD_SHIFT+:`MCQ_WORDS_W];
  assign hdr_units = len_units_sum[UNIT_SHIFT+:`MCQ_UNITS_W];
  assign hdr_beats = {
    {(`MCQ_WORDS_W - LEN_W + BEAT_SHIFT) {1'b0}}, len_beats_sum[LEN_W-1:BEAT_SHIFT]
  };

  // Take the gang block vector at a packet boundary
  // A port row takes it whenever the check stage leaves no packet open, so
  // the entry popped in that cycle, which is then a header, is judged under
  // the newest vector. Taking it only once the check stage is idle would
  // judge a header that follows a long packet back to back under a vector
  // as old as that packet. A gang lane keeps the vector while its head holds
  // a header, so the header check always sees the vector in use when its
  // packet starts.
  assign block_take = cfg_row_gang ? gang_take : !open_next && !drop_next;
  assign block_next = block_take ? cfg_gang_block : block_reg;

  // Take the plane and residence settings with the gang block vector
  assign plane_id_next = block_take ? cfg_plane_id : plane_id_reg;
  assign plane_check_next = block_take ? cfg_plane_check : plane_check_reg;
  assign residence_next = block_take ? cfg_stamp_residence : residence_reg;

  always @(posedge core_clk) begin
    if (core_rst) begin
      block_reg       <= {GROUPS{1'b0}};
      plane_id_reg    <= {`MCQ_PLANE_ID_W{1'b0}};
      plane_check_reg <= 1'b0;
      residence_reg   <= 1'b0;
      ack_reg         <= 1'b0;
      enable_reg      <= 1'b0;
    end else begin
      block_reg       <= block_next;
      plane_id_reg    <= plane_id_next;
      plane_check_reg <= plane_check_next;
      residence_reg   <= residence_next;
      ack_reg         <= block_next == cfg_gang_block;
      enable_reg      <= cfg_in_enable;
    end
  end

  // Reject the members of active gangs and every port of a blocked group
  always @* begin : reject
    integer group;
    for (group = 0; group < GROUPS; group = group + 1) begin
      reject_bits[group*GANG_LANES+:GANG_LANES] = {
        {(GANG_LANES - 1) {block_next[group] || cfg_gang_active[group]}}, block_next[group]
      };
    end
  end

  // Count the classes of the row mode
  // The reserved mode value is treated as one class.
  always @* begin
    case (cfg_mode)
      `MCQ_MODE_TWO:  class_count = 2;
      `MCQ_MODE_FOUR: class_count = `MCQ_CLASSES;
      default:        class_count = 1;
    endcase
  end

  // Check the plane of the header
  // A header whose CRC fails is dropped as before, and counted as a plane
  // mismatch only when its CRC checks, because its plane field is suspect.
  assign hdr_plane_bad = plane_check_next && hdr_plane != plane_id_next;
  assign hdr_plane_drop = hdr_plane_bad && crc_calc == hdr_crc;

  // Check the header
  assign hdr_drop = (crc_calc != hdr_crc)
      || hdr_plane_bad
      || ({1'b0, hdr_class} >= class_count)
      || (hdr_len == {`MCQ_HDR_LEN_W{1'b0}})
      || (hdr_len > `MCQ_MAX_BYTES)
      || (hdr_mask == {`MCQ_HDR_MASK_W{1'b0}})
      || ((hdr_mask & ~PORT_BITS) != {`MCQ_HDR_MASK_W{1'b0}})
      || ((hdr_mask[NUM_PORTS-1:0] & reject_bits) != {NUM_PORTS{1'b0}});

  assign hdr_mark = (hdr_len[UNIT_SHIFT-1:0] != {UNIT_SHIFT{1'b0}})
      || (hdr_len < `MCQ_MIN_BYTES)
      || ((hdr_mask[NUM_PORTS-1:0] & ~cfg_out_enable) != {NUM_PORTS{1'b0}});

  // Keep the result with the entry it belongs to
  // A gang lane evaluates the entry that enters its head register. The input
  // enable is taken there too, so a header that waits for a late lane is
  // judged by the enable in force when it arrived.
  assign hdr_load = !cfg_row_gang || gang_fifo_ready;

  always @(posedge core_clk) begin
    if (hdr_load) begin
      hdr_drop_reg    <= hdr_drop;
      hdr_plane_reg   <= hdr_plane_drop;
      hdr_mark_reg    <= hdr_mark;
      hdr_enable_reg  <= cfg_in_enable;
      hdr_stamped_reg <= residence_next;
      hdr_words_reg   <= hdr_words;
      hdr_units_reg   <= hdr_units;
      hdr_beats_reg   <= hdr_beats;
    end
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

  // Place the word in the beats of a gang output
  assign word_index = start ? {`MCQ_WORDS_W{1'b0}} : beats_reg;
  assign word_beat = word_index >> LANE_W;
  assign cur_beats = start ? hdr_beats_reg : pkt_beats_reg;
  assign word_beat_first = word_beat == {`MCQ_WORDS_W{1'b0}};
  assign word_beat_last = emit_last || word_beat + 1'b1 == cur_beats;

  // Encode the four lanes
  // A filler word carries zero data, whose code word is also zero. An input
  // disable turns the next word of an open packet into such a filler.
  assign emit_filler = cfg_row_gang ? gang_fill : is_marker || close_disabled;
  assign emit_data = emit_filler ? {`MCQ_WORD_W{1'b0}} : in_data_reg;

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
      time_reg      <= {`MCQ_TIME_W{1'b0}};
    end else begin
      open_reg      <= open_next;
      drop_reg      <= drop_next;
      beats_reg     <= beats_next;
      pkt_error_reg <= pkt_error_next;
      time_reg      <= time_reg + 1'b1;
    end
  end

  always @(posedge core_clk) begin
    if (core_rst) begin
      pkt_mask_reg  <= {NUM_PORTS{1'b0}};
      pkt_class_reg <= {`MCQ_CLASS_W{1'b0}};
      pkt_words_reg <= {`MCQ_WORDS_W{1'b0}};
      pkt_units_reg <= {`MCQ_UNITS_W{1'b0}};
      pkt_beats_reg <= {`MCQ_WORDS_W{1'b0}};
      pkt_mark_reg  <= 1'b0;
    end else if (start_kept) begin
      pkt_mask_reg  <= in_mask;
      pkt_class_reg <= in_class;
      pkt_words_reg <= hdr_words_reg;
      pkt_units_reg <= hdr_units_reg;
      pkt_beats_reg <= hdr_beats_reg;
      pkt_mark_reg  <= hdr_mark_reg;
    end
  end

  // Keep the residence decision of the open packet
  always @(posedge core_clk) begin
    if (core_rst) begin
      pkt_stamped_reg <= 1'b0;
    end else if (start_kept) begin
      pkt_stamped_reg <= hdr_stamped_reg;
    end
  end

  // Register the check stage
  // The lane unit's word counts only in gang mode, so that a port row never
  // depends on the lane unit's state. It is idle outside gang mode anyway.
  always @(posedge core_clk) begin
    if (core_rst) begin
      out_valid_reg     <= 1'b0;
      evt_protocol_reg  <= 1'b0;
      evt_marked_reg    <= 1'b0;
      evt_link_loss_reg <= 1'b0;
      evt_length_reg    <= 1'b0;
      evt_packet_in_reg <= 1'b0;
      evt_disabled_reg  <= 1'b0;
      evt_plane_reg     <= 1'b0;
    end else begin
      out_valid_reg     <= emit || (cfg_row_gang && gang_emit);
      evt_protocol_reg  <= (start && cfg_in_enable && hdr_drop_reg) || gang_evt_protocol;
      evt_marked_reg    <= (start_kept && hdr_mark_reg) || gang_evt_marked;
      evt_link_loss_reg <= (is_marker && open_reg) || close_disabled || gang_evt_link_loss;
      evt_length_reg    <= length_error || gang_evt_length;
      evt_packet_in_reg <= start_kept || gang_evt_packet_in;
      evt_disabled_reg  <= start_disabled || gang_evt_disabled;
      evt_plane_reg     <= (start && cfg_in_enable && hdr_plane_reg) || gang_evt_plane;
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
      idle_reg     <= s_fifo_empty && !in_valid_reg && !open_reg && !drop_reg && gang_idle
          && !out_valid_reg && row_busy_reg == {`MCQ_ROW_STAGES{1'b0}};
    end
  end

  // Register the row word
  // A port packet to an output gang spreads its words over the gang's
  // columns and writes the pads of its last beat with its last word.
  always @(posedge core_clk) begin
    out_code_reg  <= code;
    out_stamp_reg <= time_reg;
    if (cfg_row_gang) begin
      out_first_reg      <= gang_first;
      out_last_reg       <= gang_last;
      out_beat_first_reg <= gang_first;
      out_beat_last_reg  <= gang_last;
      out_error_reg      <= gang_error;
      out_mask_reg       <= lane_mask(gang_mask, cfg_gang_active, cfg_lane, 1'b0);
      out_class_reg      <= gang_class;
      out_words_reg      <= gang_words;
      out_units_reg      <= gang_units;
      out_beats_reg      <= gang_beats;
      out_mark_reg       <= gang_mark;
      out_stamped_reg    <= gang_stamped;
    end else begin
      out_first_reg <= start;
      out_last_reg <= emit_last;
      out_beat_first_reg <= word_beat_first;
      out_beat_last_reg <= word_beat_last;
      out_error_reg <= emit_error;
      out_mask_reg <= lane_mask(
          start ? in_mask : pkt_mask_reg, cfg_gang_active, word_index[LANE_W-1:0], emit_last
      );
      out_beats_reg <= cur_beats;
      if (start) begin
        out_class_reg   <= in_class;
        out_words_reg   <= hdr_words_reg;
        out_units_reg   <= hdr_units_reg;
        out_mark_reg    <= hdr_mark_reg;
        out_stamped_reg <= hdr_stamped_reg;
      end else begin
        out_class_reg   <= pkt_class_reg;
        out_words_reg   <= pkt_words_reg;
        out_units_reg   <= pkt_units_reg;
        out_mark_reg    <= pkt_mark_reg;
        out_stamped_reg <= pkt_stamped_reg;
      end
    end
  end

  // Pipeline the row bus
  assign row_in = {
    out_first_reg,
    out_last_reg,
    out_beat_first_reg,
    out_beat_last_reg,
    out_beats_reg,
    out_code_reg,
    out_mask_reg,
    out_class_reg,
    out_words_reg,
    out_units_reg,
    out_mark_reg,
    out_error_reg,
    out_stamped_reg,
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
          m_row_beat_first,
          m_row_beat_last,
          m_row_beats,
          m_row_data,
          m_row_mask,
          m_row_class,
          m_row_words,
          m_row_units,
          m_row_mark,
          m_row_error,
          m_row_stamped,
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
  assign m_evt_plane = evt_plane_reg;
  assign m_idle = idle_reg;

  // Drive the gang reports of the leader
  // Every lane drives them, and only the leader's are taken.
  assign m_gang_ack = ack_reg;
  assign m_gang_enable = hdr_enable_reg;
  assign m_gang_drop = hdr_drop_reg;
  assign m_gang_mark = hdr_mark_reg;
  assign m_gang_mask = gang_head_data[`MCQ_HDR_MASK_LSB+:NUM_PORTS];
  assign m_gang_class = gang_head_data[`MCQ_HDR_CLASS_LSB+:`MCQ_HDR_CLASS_W];
  assign m_gang_words = hdr_words_reg;
  assign m_gang_units = hdr_units_reg;
  assign m_gang_beats = hdr_beats_reg;
  assign m_gang_stamped = hdr_stamped_reg;

endmodule
