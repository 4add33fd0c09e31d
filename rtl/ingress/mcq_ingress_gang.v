// Ingress gang lane

`include "mcq_defs.vh"

module mcq_ingress_gang #(
    parameter NUM_PORTS = 32
) (
    input  wire                    core_clk,
    input  wire                    core_rst,
    input  wire                    cfg_row_gang,
    input  wire                    cfg_leader,
    input  wire                    cfg_in_enable,
    output wire                    s_fifo_ready,
    input  wire                    s_fifo_empty,
    input  wire [ `MCQ_WORD_W-1:0] s_fifo_data,
    input  wire                    s_fifo_last,
    input  wire                    s_fifo_user,
    input  wire [ `MCQ_KIND_W-1:0] s_fifo_kind,
    output wire [ `MCQ_WORD_W-1:0] m_head_data,
    output wire                    m_take,
    output wire                    m_gang_ready,
    output wire                    m_gang_seen,
    output wire                    m_gang_start,
    output wire                    m_gang_error,
    output wire                    m_gang_loss,
    output wire                    m_gang_length,
    input  wire [             3:0] s_gang_ready,
    input  wire [             3:0] s_gang_seen,
    input  wire [             3:0] s_gang_error,
    input  wire [             3:0] s_gang_loss,
    input  wire [             3:0] s_gang_length,
    input  wire                    s_gang_start,
    input  wire                    s_gang_enable,
    input  wire                    s_gang_drop,
    input  wire                    s_gang_mark,
    input  wire [   NUM_PORTS-1:0] s_gang_mask,
    input  wire [`MCQ_CLASS_W-1:0] s_gang_class,
    input  wire [`MCQ_WORDS_W-1:0] s_gang_words,
    input  wire [`MCQ_UNITS_W-1:0] s_gang_units,
    input  wire [`MCQ_WORDS_W-1:0] s_gang_beats,
    input  wire                    s_gang_stamped,
    input  wire                    s_head_plane,
    output wire                    m_emit,
    output wire                    m_first,
    output wire                    m_last,
    output wire                    m_fill,
    output wire                    m_error,
    output wire [   NUM_PORTS-1:0] m_mask,
    output wire [`MCQ_CLASS_W-1:0] m_class,
    output wire [`MCQ_WORDS_W-1:0] m_words,
    output wire [`MCQ_UNITS_W-1:0] m_units,
    output wire [`MCQ_WORDS_W-1:0] m_beats,
    output wire                    m_mark,
    output wire                    m_stamped,
    output wire                    m_evt_protocol,
    output wire                    m_evt_marked,
    output wire                    m_evt_link_loss,
    output wire                    m_evt_length,
    output wire                    m_evt_packet_in,
    output wire                    m_evt_disabled,
    output wire                    m_evt_plane,
    output wire                    m_idle
);

  // Lane states
  // A lane owes words while its share of the open packet is not complete,
  // fills once it ended early, and discards up to its tlast or, after a
  // link reset, up to its reset marker.
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] LANE_IDLE = 3'd0;
  localparam [STATE_W-1:0] LANE_OWED = 3'd1;
  localparam [STATE_W-1:0] LANE_FILL = 3'd2;
  localparam [STATE_W-1:0] LANE_DISCARD = 3'd3;
  localparam [STATE_W-1:0] LANE_ORPHAN = 3'd4;

  // Head entry
  reg                     head_valid_reg;
  wire                    head_valid_next;
  reg  [ `MCQ_WORD_W-1:0] head_data_reg;
  reg                     head_last_reg;
  reg                     head_user_reg;
  reg  [ `MCQ_KIND_W-1:0] head_kind_reg;
  wire                    head_load;
  wire                    fifo_repeat;
  wire                    head_marker;
  wire                    head_gap;
  wire [ `MCQ_KIND_W-1:0] head_kind_next;
  wire                    head_user_next;
  wire                    head_word_next;
  wire                    head_gap_next;

  // Gang packet, kept alike in every lane
  reg                     open_reg;
  reg                     open_next;
  reg                     close_reg;
  reg                     close_next;
  reg  [`MCQ_WORDS_W-1:0] beat_reg;
  reg  [`MCQ_WORDS_W-1:0] beat_next;
  reg  [`MCQ_WORDS_W-1:0] beats_reg;
  reg  [`MCQ_WORDS_W-1:0] beats_next;

  // Lane state
  reg  [     STATE_W-1:0] state_reg;
  reg  [     STATE_W-1:0] state_next;
  reg                     seen_reg;
  reg                     seen_next;
  reg                     ready_reg;
  wire                    ready_next;
  wire                    ready_beat;
  wire                    ready_boundary;
  reg                     start_reg;
  wire                    start_next;

  // Steps
  wire                    all_ready;
  wire                    all_seen;
  wire                    step_clear;
  wire                    step_start;
  wire                    step_resync;
  wire                    step_close;
  wire                    step_beat;
  wire                    start_kept;
  wire                    last_beat;

  // Lane action of the step
  reg                     pop;
  reg                     lane_fill;
  reg                     lane_user;
  reg                     lane_loss;
  reg                     lane_length;

  // Check stage
  reg                     chk_valid_reg;
  reg                     chk_start_reg;
  reg                     chk_first_reg;
  reg                     chk_last_reg;
  reg                     chk_fill_reg;
  reg                     chk_error_reg;
  reg                     chk_loss_reg;
  reg                     chk_length_reg;
  reg                     chk_enable_reg;
  reg                     chk_drop_reg;
  reg                     chk_plane_reg;
  reg  [   NUM_PORTS-1:0] pkt_mask_reg;
  reg  [`MCQ_CLASS_W-1:0] pkt_class_reg;
  reg  [`MCQ_WORDS_W-1:0] pkt_words_reg;
  reg  [`MCQ_UNITS_W-1:0] pkt_units_reg;
  reg  [`MCQ_WORDS_W-1:0] pkt_beats_reg;
  reg                     pkt_mark_reg;
  reg                     pkt_stamped_reg;
  reg                     acc_error_reg;
  reg                     acc_loss_reg;
  reg                     acc_length_reg;
  wire                    beat_error;
  wire                    beat_loss;
  wire                    beat_length;

  // Classify the head entry
  // A marker whose user bit is low follows a gap. It can only meet a lane
  // that owes words or discards, so one seen between packets is dropped.
  assign head_marker = head_valid_reg && head_kind_reg == `MCQ_KIND_TRUNCATE;
  assign head_gap = head_marker && !head_user_reg;

  // Decode the step of all lanes
  // Every lane decodes the same registered reports, so the lanes pop in the
  // same cycle without a round trip through the leader.
  assign all_ready = &s_gang_ready;
  assign all_seen = &s_gang_seen;
  assign step_clear = !open_reg && all_seen;
  assign step_start = !open_reg && !all_seen && all_ready && s_gang_start;
  assign step_resync = !open_reg && !all_seen && all_ready && !s_gang_start;
  assign step_close = open_reg && (close_reg || !cfg_in_enable);
  assign step_beat = open_reg && !step_close && all_ready;
  assign start_kept = step_start && s_gang_enable && !s_gang_drop;
  assign last_beat = step_start ? s_gang_beats == 1 : beat_reg + 1'b1 == beats_reg;

  // Lane state after a word of the lane's share
  function automatic [STATE_W-1:0] after_word;
    input word_last;
    input share_end;
    begin
      if (word_last) begin
        after_word = share_end ? LANE_IDLE : LANE_FILL;
      end else begin
        after_word = share_end ? LANE_DISCARD : LANE_OWED;
      end
    end
  endfunction

  // Act on the step
  always @* begin
    state_next  = state_reg;
    seen_next   = seen_reg;
    pop         = 1'b0;
    lane_fill   = 1'b0;
    lane_user   = 1'b0;
    lane_loss   = 1'b0;
    lane_length = 1'b0;

    if (step_clear) begin
      seen_next = 1'b0;
    end

    // Start a packet on every lane
    // A lane past its reset marker fills the whole packet, because the
    // reset cut its share.
    if (step_start) begin
      if (seen_reg || head_marker) begin
        pop        = !seen_reg;
        seen_next  = seen_reg || head_user_reg;
        lane_fill  = 1'b1;
        lane_loss  = 1'b1;
        state_next = (start_kept && !last_beat) ? LANE_FILL : LANE_IDLE;
      end else begin
        pop       = 1'b1;
        lane_user = head_user_reg;
        if (!start_kept) begin
          state_next = head_last_reg ? LANE_IDLE : LANE_DISCARD;
        end else begin
          lane_length = head_last_reg != last_beat;
          state_next  = after_word(head_last_reg, last_beat);
        end
      end
    end

    // Take the next beat
    if (step_beat) begin
      if (state_reg == LANE_FILL) begin
        lane_fill = 1'b1;
        if (last_beat) begin
          state_next = LANE_IDLE;
        end
      end else if (head_marker) begin
        pop        = 1'b1;
        seen_next  = seen_reg || head_user_reg;
        lane_fill  = 1'b1;
        lane_loss  = 1'b1;
        state_next = last_beat ? LANE_IDLE : LANE_FILL;
      end else begin
        pop         = 1'b1;
        lane_user   = head_user_reg;
        lane_length = head_last_reg != last_beat;
        state_next  = after_word(head_last_reg, last_beat);
      end
    end

    // Close the packet on an input disable
    // Every remaining beat is a filler, and each lane drops the rest of its
    // share up to its tlast. The lane's own enable follows the leader's bit,
    // while the start takes the enable held with the leader's header.
    if (step_close) begin
      lane_fill = 1'b1;
      lane_loss = 1'b1;
      if (state_reg == LANE_OWED) begin
        state_next = LANE_DISCARD;
      end else if (state_reg == LANE_FILL && last_beat) begin
        state_next = LANE_IDLE;
      end
    end

    // Realign the lanes after a link reset
    // Words ahead of a lane's reset marker belong to a packet whose header
    // never arrived, so the lane drops them.
    if (step_resync && !seen_reg) begin
      if (head_marker) begin
        pop       = 1'b1;
        seen_next = 1'b1;
      end else begin
        state_next = LANE_ORPHAN;
      end
    end

    // Discard on the lane alone
    if (state_reg == LANE_DISCARD && head_valid_reg) begin
      pop = 1'b1;
      if (head_marker) begin
        seen_next  = seen_reg || head_user_reg;
        state_next = LANE_IDLE;
      end else if (head_last_reg) begin
        state_next = LANE_IDLE;
      end
    end

    if (state_reg == LANE_ORPHAN && head_valid_reg) begin
      pop = 1'b1;
      if (head_marker && head_user_reg) begin
        seen_next  = 1'b1;
        state_next = LANE_IDLE;
      end
    end

    if (state_reg == LANE_IDLE && !open_reg && !seen_reg && head_gap) begin
      pop = 1'b1;
    end
  end

  // Advance the gang packet
  always @* begin
    open_next  = open_reg;
    close_next = close_reg;
    beat_next  = beat_reg;
    beats_next = beats_reg;

    if (step_start) begin
      open_next  = start_kept && !last_beat;
      close_next = 1'b0;
      beat_next  = {{(`MCQ_WORDS_W - 1) {1'b0}}, 1'b1};
      beats_next = s_gang_beats;
    end else if (step_beat || step_close) begin
      open_next  = !last_beat;
      close_next = step_close && !last_beat;
      beat_next  = beat_reg + 1'b1;
    end
  end

  // Refill the head from the FIFO
  // A reset marker without its first flag repeats the reset of the marker
  // ahead of it. It is popped and never enters the head, because lanes whose
  // FIFOs were full during the reset hold fewer repeats than the others.
  assign fifo_repeat = s_fifo_kind == `MCQ_KIND_TRUNCATE && s_fifo_user
      && !s_fifo_data[`MCQ_MARKER_FIRST];
  assign head_load = !head_valid_reg || pop;
  assign head_valid_next = head_load ? !s_fifo_empty && !fifo_repeat : head_valid_reg;
  assign head_kind_next = head_load ? s_fifo_kind : head_kind_reg;
  assign head_user_next = head_load ? s_fifo_user : head_user_reg;
  assign head_word_next = head_valid_next && head_kind_next == `MCQ_KIND_WORD;
  assign head_gap_next = head_valid_next && head_kind_next == `MCQ_KIND_TRUNCATE && !head_user_next;

  always @(posedge core_clk) begin
    if (head_load) begin
      head_data_reg <= s_fifo_data;
      head_last_reg <= s_fifo_last;
      head_user_reg <= s_fifo_user;
      head_kind_reg <= s_fifo_kind;
    end
  end

  // Report readiness for the next step
  // The reports are taken from next-cycle state, so a lane that keeps
  // finding words is ready for a step in every cycle.
  assign ready_beat = state_next == LANE_FILL || (state_next == LANE_OWED && head_valid_next);
  assign ready_boundary = state_next == LANE_IDLE && (seen_next || (head_valid_next && !head_gap_next));
  assign ready_next = open_next ? ready_beat : ready_boundary;
  assign start_next = state_next == LANE_IDLE && !seen_next && head_word_next;

  always @(posedge core_clk) begin
    if (core_rst || !cfg_row_gang) begin
      head_valid_reg <= 1'b0;
      open_reg       <= 1'b0;
      close_reg      <= 1'b0;
      beat_reg       <= {`MCQ_WORDS_W{1'b0}};
      beats_reg      <= {`MCQ_WORDS_W{1'b0}};
      state_reg      <= LANE_IDLE;
      seen_reg       <= 1'b0;
      ready_reg      <= 1'b0;
      start_reg      <= 1'b0;
    end else begin
      head_valid_reg <= head_valid_next;
      open_reg       <= open_next;
      close_reg      <= close_next;
      beat_reg       <= beat_next;
      beats_reg      <= beats_next;
      state_reg      <= state_next;
      seen_reg       <= seen_next;
      ready_reg      <= ready_next;
      start_reg      <= start_next;
    end
  end

  // Register the step for the check stage
  always @(posedge core_clk) begin
    if (core_rst || !cfg_row_gang) begin
      chk_valid_reg  <= 1'b0;
      chk_start_reg  <= 1'b0;
      chk_error_reg  <= 1'b0;
      chk_loss_reg   <= 1'b0;
      chk_length_reg <= 1'b0;
    end else begin
      chk_valid_reg  <= start_kept || step_beat || step_close;
      chk_start_reg  <= step_start;
      chk_error_reg  <= lane_fill || lane_user || lane_length;
      chk_loss_reg   <= lane_loss;
      chk_length_reg <= lane_length;
    end
  end

  always @(posedge core_clk) begin
    chk_first_reg  <= step_start;
    chk_last_reg   <= last_beat;
    chk_fill_reg   <= lane_fill;
    chk_enable_reg <= s_gang_enable;
    chk_drop_reg   <= s_gang_drop;
    chk_plane_reg  <= s_head_plane;
  end

  // Take the leader's header result
  always @(posedge core_clk) begin
    if (step_start) begin
      pkt_mask_reg    <= s_gang_mask;
      pkt_class_reg   <= s_gang_class;
      pkt_words_reg   <= s_gang_words;
      pkt_units_reg   <= s_gang_units;
      pkt_beats_reg   <= s_gang_beats;
      pkt_mark_reg    <= s_gang_mark;
      pkt_stamped_reg <= s_gang_stamped;
    end
  end

  // Combine the errors of the four lanes
  // Every lane sees the same lane reports, so the last word of every slice
  // carries the same error flag.
  assign beat_error  = (!chk_first_reg && acc_error_reg) || (|s_gang_error);
  assign beat_loss   = (!chk_first_reg && acc_loss_reg) || (|s_gang_loss);
  assign beat_length = (!chk_first_reg && acc_length_reg) || (|s_gang_length);

  always @(posedge core_clk) begin
    if (core_rst || !cfg_row_gang) begin
      acc_error_reg  <= 1'b0;
      acc_loss_reg   <= 1'b0;
      acc_length_reg <= 1'b0;
    end else if (chk_valid_reg) begin
      acc_error_reg  <= beat_error;
      acc_loss_reg   <= beat_loss;
      acc_length_reg <= beat_length;
    end
  end

  // Drive the check stage
  assign m_emit          = chk_valid_reg;
  assign m_first         = chk_first_reg;
  assign m_last          = chk_last_reg;
  assign m_fill          = chk_fill_reg;
  assign m_error         = beat_error;
  assign m_mask          = pkt_mask_reg;
  assign m_class         = pkt_class_reg;
  assign m_words         = pkt_words_reg;
  assign m_units         = pkt_units_reg;
  assign m_beats         = pkt_beats_reg;
  assign m_mark          = pkt_mark_reg;
  assign m_stamped       = pkt_stamped_reg;

  // Count each gang packet once, at the leader
  // A packet cut by link loss or a disable counts as link loss only, even
  // when a lane also had a length error.
  assign m_evt_packet_in = cfg_leader && chk_start_reg && chk_enable_reg && !chk_drop_reg;
  assign m_evt_marked    = m_evt_packet_in && pkt_mark_reg;
  assign m_evt_protocol  = cfg_leader && chk_start_reg && chk_enable_reg && chk_drop_reg;
  assign m_evt_disabled  = cfg_leader && chk_start_reg && !chk_enable_reg;

  // Count a plane mismatch with its protocol error
  // The leader's own header result is the one the set was judged by.
  assign m_evt_plane     = m_evt_protocol && chk_plane_reg;
  assign m_evt_link_loss = cfg_leader && chk_valid_reg && chk_last_reg && beat_loss;
  assign m_evt_length    = cfg_leader && chk_valid_reg && chk_last_reg && beat_length && !beat_loss;

  // Drive the FIFO and the reports
  assign s_fifo_ready    = head_load && !s_fifo_empty;
  assign m_head_data     = head_data_reg;
  assign m_take          = !open_reg && (!head_valid_reg || pop);
  assign m_gang_ready    = ready_reg;
  assign m_gang_seen     = seen_reg;
  assign m_gang_start    = start_reg;
  assign m_gang_error    = chk_error_reg;
  assign m_gang_loss     = chk_loss_reg;
  assign m_gang_length   = chk_length_reg;
  assign m_idle          = !head_valid_reg && !open_reg && state_reg == LANE_IDLE && !chk_valid_reg;

endmodule
