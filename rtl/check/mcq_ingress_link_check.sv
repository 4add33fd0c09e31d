// Ingress link side checker

module mcq_ingress_link_check (
    input wire link_clk,
    input wire framing_rst,
    input wire in_packet_reg,
    input wire discard_reg,
    input wire ready_reg,
    input wire hold_sync,
    input wire s_axis_tready
);

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (link_clk),
      .rst  (framing_rst),
      .armed(armed)
  );

  // A drain hold never lowers tready inside a packet
  a_hold_between_packets :
  assert property (@(posedge link_clk) disable iff (framing_rst || !armed)
      (in_packet_reg || discard_reg) && ready_reg |-> s_axis_tready);

  // A hold between packets keeps tready low
  a_hold_closes :
  assert property (@(posedge link_clk) disable iff (framing_rst || !armed)
      hold_sync && !in_packet_reg && !discard_reg |-> !s_axis_tready);

  c_hold_at_boundary :
  cover property (@(posedge link_clk) disable iff (framing_rst || !armed)
      hold_sync && ready_reg && !in_packet_reg && !discard_reg);

endmodule

bind mcq_ingress_link mcq_ingress_link_check u_mcq_ingress_link_check (
    .link_clk     (link_clk),
    .framing_rst  (framing_rst),
    .in_packet_reg(in_packet_reg),
    .discard_reg  (discard_reg),
    .ready_reg    (ready_reg),
    .hold_sync    (hold_sync),
    .s_axis_tready(s_axis_tready)
);
