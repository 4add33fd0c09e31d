// Egress gap checker

module mcq_egress_gap_check (
    input wire link_clk,
    input wire link_rst,
    input wire link_core_rst,
    input wire m_axis_tvalid,
    input wire m_axis_tready,
    input wire m_axis_tlast
);

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (link_clk),
      .rst  (link_rst || link_core_rst),
      .armed(armed)
  );

  // Track a packet whose first word has left while tready stays high
  logic inside_reg;
  logic ready_run_reg;

  always_ff @(posedge link_clk) begin
    if (link_rst || link_core_rst) begin
      inside_reg    <= 1'b0;
      ready_run_reg <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      inside_reg    <= !m_axis_tlast;
      ready_run_reg <= !m_axis_tlast;
    end else if (!m_axis_tready) begin
      ready_run_reg <= 1'b0;
    end
  end

  a_no_gap :
  assert property (@(posedge link_clk) disable iff (link_rst || link_core_rst || !armed)
      inside_reg && ready_run_reg && m_axis_tready |-> m_axis_tvalid);

endmodule

bind mcq_colread mcq_egress_gap_check u_gap_check (
    .link_clk     (link_clk),
    .link_rst     (link_rst),
    .link_core_rst(link_core_rst),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast)
);
