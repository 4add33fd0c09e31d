// Ingress check stage assertions

`include "mcq_defs.vh"

module mcq_ingress_core_check #(
    parameter NUM_PORTS = 32
) (
    input wire                        core_clk,
    input wire                        core_rst,
    input wire                        cfg_row_gang,
    input wire                        open_next,
    input wire                        drop_next,
    input wire [     NUM_PORTS/4-1:0] block_reg,
    input wire [                 1:0] cfg_lane,
    input wire                        hdr_load,
    input wire [ `MCQ_PLANE_ID_W-1:0] plane_id_next,
    input wire                        plane_check_next,
    input wire [`MCQ_HDR_PLANE_W-1:0] in_plane,
    input wire                        start_kept,
    input wire [`MCQ_HDR_PLANE_W-1:0] head_plane,
    input wire                        gang_emit,
    input wire                        gang_first
);


  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (core_clk),
      .rst  (core_rst),
      .armed(armed)
  );

  // A port row takes a new gang block vector only between packets
  a_block_at_boundary :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      !cfg_row_gang && (open_next || drop_next) |=> block_reg == $past(
      block_reg
  ));

  // Keep the plane setting each header was judged under
  // The setting is latched with the header result, so it belongs to the
  // entry in the check stage of a port row and to the head entry of a gang
  // lane.
  logic [`MCQ_PLANE_ID_W-1:0] judged_id_reg;
  logic judged_check_reg;

  always_ff @(posedge core_clk) begin
    if (hdr_load) begin
      judged_id_reg    <= plane_id_next;
      judged_check_reg <= plane_check_next;
    end
  end

  wire port_plane_bad = judged_check_reg && in_plane != judged_id_reg;
  wire head_plane_bad = judged_check_reg && head_plane != judged_id_reg;

  // No header of another plane is written while its check was on
  a_plane_port_dropped :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      !cfg_row_gang && start_kept |-> !port_plane_bad);

  // A gang leader emits its first word the cycle after the start
  a_plane_gang_dropped :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      cfg_row_gang && cfg_lane == 2'd0 && gang_emit && gang_first |-> !$past(
      head_plane_bad
  ));

endmodule

bind mcq_ingress_core mcq_ingress_core_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_ingress_core_check (
    .core_clk        (core_clk),
    .core_rst        (core_rst),
    .cfg_row_gang    (cfg_row_gang),
    .open_next       (open_next),
    .drop_next       (drop_next),
    .block_reg       (block_reg),
    .cfg_lane        (cfg_lane),
    .hdr_load        (hdr_load),
    .plane_id_next   (plane_id_next),
    .plane_check_next(plane_check_next),
    .in_plane        (in_data_reg[`MCQ_HDR_PLANE_LSB+:`MCQ_HDR_PLANE_W]),
    .start_kept      (start_kept),
    .head_plane      (gang_head_data[`MCQ_HDR_PLANE_LSB+:`MCQ_HDR_PLANE_W]),
    .gang_emit       (gang_emit),
    .gang_first      (gang_first)
);
