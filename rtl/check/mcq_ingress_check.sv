// Ingress checker

`include "mcq_defs.vh"

module mcq_ingress_check #(
    parameter NUM_PORTS = 32
) (
    input wire                    link_clk,
    input wire                    link_rst,
    input wire                    link_core_rst,
    input wire                    s_axis_tready,
    input wire                    core_clk,
    input wire                    core_rst,
    input wire                    cfg_row_gang,
    input wire [             1:0] cfg_lane,
    input wire [ NUM_PORTS/4-1:0] cfg_gang_active,
    input wire                    m_row_valid,
    input wire                    m_row_first,
    input wire                    m_row_last,
    input wire                    m_row_beat_first,
    input wire                    m_row_beat_last,
    input wire [`MCQ_WORDS_W-1:0] m_row_beats,
    input wire [   NUM_PORTS-1:0] m_row_mask,
    input wire [`MCQ_CLASS_W-1:0] m_row_class,
    input wire [`MCQ_WORDS_W-1:0] m_row_words,
    input wire [`MCQ_UNITS_W-1:0] m_row_units,
    input wire                    m_row_mark,
    input wire                    m_row_stamped
);

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (core_clk),
      .rst  (core_rst),
      .armed(armed)
  );


  localparam GANG_LANES = 4;
  localparam GROUPS = NUM_PORTS / GANG_LANES;

  // Track the packet on the row bus
  logic                    open_reg;
  logic [`MCQ_WORDS_W-1:0] beats_reg;
  logic [   NUM_PORTS-1:0] mask_reg;
  logic [`MCQ_CLASS_W-1:0] class_reg;
  logic [`MCQ_WORDS_W-1:0] words_reg;
  logic [`MCQ_UNITS_W-1:0] units_reg;
  logic [`MCQ_WORDS_W-1:0] slice_reg;
  logic                    mark_reg;
  logic                    stamped_reg;
  logic [`MCQ_WORDS_W-1:0] beat_count;
  logic [`MCQ_WORDS_W-1:0] declared;
  logic [   NUM_PORTS-1:0] gang_bits;
  logic [   NUM_PORTS-1:0] first_mask;
  logic [   NUM_PORTS-1:0] expected_gang_mask;
  logic [             1:0] word_lane;

  assign beat_count = m_row_first ? 1 : beats_reg + 1'b1;
  assign declared   = cfg_row_gang ? m_row_beats : m_row_words;
  assign word_lane  = cfg_row_gang ? cfg_lane : 2'(beat_count - 1'b1);

  // Build the gang part of the mask from the packet's first word
  // A gang lane writes column 4m+lane of every output gang m it names. A port
  // row writes column 4m+(k mod 4) for word k, and its last word also writes
  // the pad columns above that lane.
  assign first_mask = m_row_first ? m_row_mask : mask_reg;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      for (int member = 0; member < GANG_LANES; member++) begin
        gang_bits[group*GANG_LANES+member] = cfg_gang_active[group];
        expected_gang_mask[group*GANG_LANES+member] = cfg_gang_active[group]
            && first_mask[group*GANG_LANES+:GANG_LANES] != '0 && (2'(member) == word_lane
            || (!cfg_row_gang && m_row_last && 2'(member) > word_lane));
      end
    end
  end


  always @(posedge core_clk) begin
    if (core_rst) begin
      open_reg  <= 1'b0;
      beats_reg <= '0;
    end else if (m_row_valid) begin
      open_reg  <= !m_row_last;
      beats_reg <= beat_count;
      if (m_row_first) begin
        mask_reg    <= m_row_mask;
        class_reg   <= m_row_class;
        words_reg   <= m_row_words;
        units_reg   <= m_row_units;
        slice_reg   <= m_row_beats;
        mark_reg    <= m_row_mark;
        stamped_reg <= m_row_stamped;
      end
    end
  end

  // Link side holds tready low in either reset
  a_tready_reset :
  assert property (@(posedge link_clk) (link_rst || link_core_rst) |-> !s_axis_tready);

  // First word only at a packet start
  a_first_at_start :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && open_reg |-> !m_row_first);

  // No word between packets without first
  a_start_has_first :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && !open_reg |-> m_row_first);

  // Declared words in range
  a_words_range :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && m_row_first |-> m_row_words >= 1 && m_row_words <= `MCQ_MAX_WORDS);

  // Never longer than declared, closed by last
  // A gang lane counts its slice against the beats and not the words.
  a_not_longer :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid |-> beat_count <= declared);

  a_last_at_declared :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && beat_count == declared |-> m_row_last);

  // Every slice of a gang lane holds exactly its beats
  a_slice_exact :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && m_row_last && cfg_row_gang |-> beat_count == m_row_beats);

  // Beats follow from the words
  a_beats_of_words :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && m_row_first |-> m_row_beats == (m_row_words + 4'd3) >> 2);

  // Beat flags of a gang lane mark its first and last slice word
  a_lane_beat_flags :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && cfg_row_gang |-> m_row_beat_first == m_row_first
      && m_row_beat_last == m_row_last);

  // Beat flags of a port row follow the word position
  a_port_beat_flags :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && !cfg_row_gang |-> m_row_beat_first == (beat_count <= 4)
      && m_row_beat_last == (m_row_last || (beat_count - 1'b1) >> 2 == m_row_beats - 1'b1));

  // Gang outputs get the word's lane, and the last port word the pads
  a_gang_mask :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid |-> (m_row_mask & gang_bits) == expected_gang_mask);

  // Packet fields hold for the whole packet
  // The stamped flag is among them, so a commit never splits a packet.
  a_fields_stable :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && !m_row_first |-> (m_row_mask & ~gang_bits) == (mask_reg & ~gang_bits)
      && m_row_class == class_reg && m_row_words == words_reg && m_row_units == units_reg
      && m_row_mark == mark_reg && m_row_beats == slice_reg && m_row_stamped == stamped_reg);

  c_packet_short :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && m_row_last && beat_count < m_row_words);

endmodule

bind mcq_ingress mcq_ingress_check #(
    .NUM_PORTS(`MCQ_NUM_PORTS)
) u_mcq_ingress_check (
    .link_clk        (link_clk),
    .link_rst        (link_rst),
    .link_core_rst   (link_core_rst),
    .s_axis_tready   (s_axis_tready),
    .core_clk        (core_clk),
    .core_rst        (core_rst),
    .cfg_row_gang    (cfg_row_gang),
    .cfg_lane        (cfg_lane),
    .cfg_gang_active (cfg_gang_active),
    .m_row_valid     (m_row_valid),
    .m_row_first     (m_row_first),
    .m_row_last      (m_row_last),
    .m_row_beat_first(m_row_beat_first),
    .m_row_beat_last (m_row_beat_last),
    .m_row_beats     (m_row_beats),
    .m_row_mask      (m_row_mask),
    .m_row_class     (m_row_class),
    .m_row_words     (m_row_words),
    .m_row_units     (m_row_units),
    .m_row_mark      (m_row_mark),
    .m_row_stamped   (m_row_stamped)
);
