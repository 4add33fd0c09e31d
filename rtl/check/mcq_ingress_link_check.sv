// Ingress link side checker

module mcq_ingress_link_check #(
    parameter OWED_W = 2
) (
    input wire              link_clk,
    input wire              link_core_rst,
    input wire              framing_rst,
    input wire              in_packet_reg,
    input wire              discard_reg,
    input wire              ready_reg,
    input wire              hold_sync,
    input wire              s_axis_tready,
    input wire              reset_start,
    input wire              word_push,
    input wire              marker_push,
    input wire              marker_reset_reg,
    input wire [OWED_W-1:0] owed_reg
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

  // Every reset start owes a first marker
  a_reset_owes_marker :
  assert property (@(posedge link_clk) disable iff (link_core_rst || !armed)
      reset_start |=> owed_reg != '0);

  // A first marker is a reset marker
  a_first_marker_reset :
  assert property (@(posedge link_clk) disable iff (link_core_rst || !armed)
      marker_push && owed_reg != '0 |-> marker_reset_reg);

  // No word enters the FIFO ahead of a first marker
  a_first_marker_leads :
  assert property (@(posedge link_clk) disable iff (link_core_rst || !armed)
      word_push |-> owed_reg == '0);

  c_hold_at_boundary :
  cover property (@(posedge link_clk) disable iff (framing_rst || !armed)
      hold_sync && ready_reg && !in_packet_reg && !discard_reg);

endmodule

bind mcq_ingress_link mcq_ingress_link_check #(
    .OWED_W(OWED_W)
) u_mcq_ingress_link_check (
    .link_clk        (link_clk),
    .link_core_rst   (link_core_rst),
    .framing_rst     (framing_rst),
    .in_packet_reg   (in_packet_reg),
    .discard_reg     (discard_reg),
    .ready_reg       (ready_reg),
    .hold_sync       (hold_sync),
    .s_axis_tready   (s_axis_tready),
    .reset_start     (reset_start),
    .word_push       (word_push),
    .marker_push     (marker_push),
    .marker_reset_reg(marker_reset_reg),
    .owed_reg        (owed_reg)
);
