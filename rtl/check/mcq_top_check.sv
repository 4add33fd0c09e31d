// Top-level port checker

`include "mcq_defs.vh"

module mcq_top_check #(
    parameter NUM_PORTS = 32
) (
    input wire                               core_clk,
    input wire                               core_rst,
    input wire [            NUM_PORTS/4-1:0] gang_active,
    input wire [NUM_PORTS*(NUM_PORTS/4)-1:0] gang_copy,
    input wire                               link_clk,
    input wire                               link_rst,
    input wire                               link_core_rst,
    input wire                               ports_live,
    input wire [  NUM_PORTS*`MCQ_WORD_W-1:0] s_axis_tdata,
    input wire [              NUM_PORTS-1:0] s_axis_tvalid,
    input wire [              NUM_PORTS-1:0] s_axis_tready,
    input wire [              NUM_PORTS-1:0] s_axis_tlast,
    input wire [              NUM_PORTS-1:0] s_axis_tuser,
    input wire [  NUM_PORTS*`MCQ_WORD_W-1:0] m_axis_tdata,
    input wire [              NUM_PORTS-1:0] m_axis_tvalid,
    input wire [              NUM_PORTS-1:0] m_axis_tready,
    input wire [              NUM_PORTS-1:0] m_axis_tlast,
    input wire [              NUM_PORTS-1:0] m_axis_tuser,
    input wire [NUM_PORTS*`MCQ_CREDIT_W-1:0] m_credit_tdata,
    input wire [              NUM_PORTS-1:0] m_credit_tvalid,
    input wire [              NUM_PORTS-1:0] m_credit_tready
);

  wire link_hold = link_rst || link_core_rst || !ports_live;

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (link_clk),
      .rst  (link_hold),
      .armed(armed)
  );

  // Check the copies of the gang state
  wire core_armed;

  mcq_check_arm u_core_arm (
      .clk  (core_clk),
      .rst  (core_rst),
      .armed(core_armed)
  );

  a_gang_copy :
  assert property (@(posedge core_clk) disable iff (core_rst || !core_armed)
      gang_copy == {NUM_PORTS{gang_active}});

  genvar port;

  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire  [  `MCQ_WORD_W-1:0] s_data = s_axis_tdata[port*`MCQ_WORD_W+:`MCQ_WORD_W];
      wire  [  `MCQ_WORD_W-1:0] m_data = m_axis_tdata[port*`MCQ_WORD_W+:`MCQ_WORD_W];
      wire  [`MCQ_CREDIT_W-1:0] credit_data = m_credit_tdata[port*`MCQ_CREDIT_W+:`MCQ_CREDIT_W];

      // Keep the previous cycle's words
      // The words are held in explicit registers because the simulator takes
      // $past of a generate-local wire from the first iteration only.
      logic                     egress_stall_reg;
      logic [  `MCQ_WORD_W-1:0] egress_data_reg;
      logic                     egress_last_reg;
      logic                     egress_user_reg;
      logic                     credit_stall_reg;
      logic [`MCQ_CREDIT_W-1:0] credit_data_reg;
      logic                     ingress_stall_reg;
      logic [  `MCQ_WORD_W-1:0] ingress_data_reg;
      logic                     ingress_last_reg;
      logic                     ingress_user_reg;

      always_ff @(posedge link_clk) begin
        egress_stall_reg  <= m_axis_tvalid[port] && !m_axis_tready[port] && !link_hold;
        egress_data_reg   <= m_data;
        egress_last_reg   <= m_axis_tlast[port];
        egress_user_reg   <= m_axis_tuser[port];
        credit_stall_reg  <= m_credit_tvalid[port] && !m_credit_tready[port] && !link_hold;
        credit_data_reg   <= credit_data;
        ingress_stall_reg <= s_axis_tvalid[port] && !s_axis_tready[port] && !link_hold;
        ingress_data_reg  <= s_data;
        ingress_last_reg  <= s_axis_tlast[port];
        ingress_user_reg  <= s_axis_tuser[port];
      end

      // Egress word held until taken
      a_egress_stable :
      assert property (@(posedge link_clk) disable iff (link_hold || !armed)
          egress_stall_reg |-> m_axis_tvalid[port] && m_data == egress_data_reg &&
          m_axis_tlast[port] == egress_last_reg && m_axis_tuser[port] == egress_user_reg);

      // Credit word held until taken
      a_credit_stable :
      assert property (@(posedge link_clk) disable iff (link_hold || !armed)
          credit_stall_reg |-> m_credit_tvalid[port] && credit_data == credit_data_reg);

      // Flag a sender that drops or changes a word not yet taken
      // Holding the ingress word is the sender's duty, so a breach is
      // reported as a warning and not as a design failure.
      c_ingress_unstable :
      cover property (@(posedge link_clk) disable iff (link_hold || !armed)
          ingress_stall_reg && !(s_axis_tvalid[port] && s_data == ingress_data_reg &&
          s_axis_tlast[port] == ingress_last_reg && s_axis_tuser[port] == ingress_user_reg))
        $warning("ingress port %0d changed a word before it was taken", port);

      c_egress_stall :
      cover property (@(posedge link_clk) disable iff (link_hold || !armed)
          m_axis_tvalid[port] && !m_axis_tready[port]);
    end
  endgenerate

endmodule

bind mcq_top mcq_top_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_top_check (
    .core_clk       (core_clk),
    .core_rst       (core_rst),
    .gang_active    (gang_active),
    .gang_copy      (gang_copy),
    .link_clk       (link_clk),
    .link_rst       (link_rst),
    .link_core_rst  (link_core_rst),
    .ports_live     (ports_live),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tlast   (s_axis_tlast),
    .s_axis_tuser   (s_axis_tuser),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tuser   (m_axis_tuser),
    .m_credit_tdata (m_credit_tdata),
    .m_credit_tvalid(m_credit_tvalid),
    .m_credit_tready(m_credit_tready)
);
