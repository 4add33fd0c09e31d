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
    input wire                    m_row_valid,
    input wire                    m_row_first,
    input wire                    m_row_last,
    input wire [   NUM_PORTS-1:0] m_row_mask,
    input wire [`MCQ_CLASS_W-1:0] m_row_class,
    input wire [`MCQ_WORDS_W-1:0] m_row_words,
    input wire [`MCQ_UNITS_W-1:0] m_row_units,
    input wire                    m_row_mark
);

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (core_clk),
      .rst  (core_rst),
      .armed(armed)
  );


  // Track the packet on the row bus
  logic                    open_reg;
  logic [`MCQ_WORDS_W-1:0] beats_reg;
  logic [   NUM_PORTS-1:0] mask_reg;
  logic [`MCQ_CLASS_W-1:0] class_reg;
  logic [`MCQ_WORDS_W-1:0] words_reg;
  logic [`MCQ_UNITS_W-1:0] units_reg;
  logic                    mark_reg;
  logic [`MCQ_WORDS_W-1:0] beat_count;

  assign beat_count = m_row_first ? 1 : beats_reg + 1'b1;

  always @(posedge core_clk) begin
    if (core_rst) begin
      open_reg  <= 1'b0;
      beats_reg <= '0;
    end else if (m_row_valid) begin
      open_reg  <= !m_row_last;
      beats_reg <= beat_count;
      if (m_row_first) begin
        mask_reg  <= m_row_mask;
        class_reg <= m_row_class;
        words_reg <= m_row_words;
        units_reg <= m_row_units;
        mark_reg  <= m_row_mark;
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
  a_not_longer :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid |-> beat_count <= m_row_words);

  a_last_at_declared :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && beat_count == m_row_words |-> m_row_last);

  // Packet fields hold for the whole packet
  a_fields_stable :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && !m_row_first |-> m_row_mask == mask_reg && m_row_class == class_reg
      && m_row_words == words_reg && m_row_units == units_reg && m_row_mark == mark_reg);

  c_packet_short :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && m_row_last && beat_count < m_row_words);

endmodule

bind mcq_ingress mcq_ingress_check #(
    .NUM_PORTS(`MCQ_NUM_PORTS)
) u_mcq_ingress_check (
    .link_clk     (link_clk),
    .link_rst     (link_rst),
    .link_core_rst(link_core_rst),
    .s_axis_tready(s_axis_tready),
    .core_clk     (core_clk),
    .core_rst     (core_rst),
    .m_row_valid  (m_row_valid),
    .m_row_first  (m_row_first),
    .m_row_last   (m_row_last),
    .m_row_mask   (m_row_mask),
    .m_row_class  (m_row_class),
    .m_row_words  (m_row_words),
    .m_row_units  (m_row_units),
    .m_row_mark   (m_row_mark)
);
