// Top-level reset cover points

module mcq_top_cover #(
    parameter NUM_PORTS = 32
) (
    input wire                 link_clk,
    input wire                 core_rst_n,
    input wire                 link_rst_n,
    input wire                 link_rst,
    input wire                 link_core_rst,
    input wire [NUM_PORTS-1:0] s_axis_tvalid,
    input wire [NUM_PORTS-1:0] s_axis_tready,
    input wire [NUM_PORTS-1:0] s_axis_tlast,
    input wire [NUM_PORTS-1:0] m_axis_tvalid,
    input wire [NUM_PORTS-1:0] m_axis_tready,
    input wire [NUM_PORTS-1:0] m_axis_tlast
);

  wire link_hold = link_rst || link_core_rst;

  // Arm the covers after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (link_clk),
      .rst  (link_hold),
      .armed(armed)
  );

  // Follow the open packets at each port
  logic [NUM_PORTS-1:0] in_open_reg;
  logic [NUM_PORTS-1:0] out_open_reg;

  wire  [NUM_PORTS-1:0] in_beat = s_axis_tvalid & s_axis_tready;
  wire  [NUM_PORTS-1:0] out_beat = m_axis_tvalid & m_axis_tready;

  always_ff @(posedge link_clk) begin
    if (link_hold) begin
      in_open_reg  <= '0;
      out_open_reg <= '0;
    end else begin
      in_open_reg  <= (in_open_reg & ~(in_beat & s_axis_tlast)) | (in_beat & ~s_axis_tlast);
      out_open_reg <= (out_open_reg & ~(out_beat & m_axis_tlast)) | (out_beat & ~m_axis_tlast);
    end
  end

  // Each reset asserted with a packet open at the inputs and at the outputs
  c_core_reset_mid_input :
  cover property (@(posedge link_clk) disable iff (!armed) $fell(core_rst_n) && in_open_reg != '0);

  c_core_reset_mid_output :
  cover property (@(posedge link_clk) disable iff (!armed) $fell(core_rst_n) && out_open_reg != '0);

  c_link_reset_mid_input :
  cover property (@(posedge link_clk) disable iff (!armed) $fell(link_rst_n) && in_open_reg != '0);

  c_link_reset_mid_output :
  cover property (@(posedge link_clk) disable iff (!armed) $fell(link_rst_n) && out_open_reg != '0);

endmodule

bind mcq_top mcq_top_cover #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_top_cover (
    .link_clk     (link_clk),
    .core_rst_n   (core_rst_n),
    .link_rst_n   (link_rst_n),
    .link_rst     (link_rst),
    .link_core_rst(link_core_rst),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast)
);
