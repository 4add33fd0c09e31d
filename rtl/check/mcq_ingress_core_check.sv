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
    input wire                        gang_first,
    input wire                        cfg_stamp_residence,
    input wire                        residence_next,
    input wire                        gang_stamped,
    input wire                        m_row_valid,
    input wire                        m_row_first,
    input wire [     `MCQ_TIME_W-1:0] m_row_stamp,
    input wire                        m_row_stamped
);

  localparam STAGES = `MCQ_ROW_STAGES;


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

  // Count core cycles from the core reset
  logic [`MCQ_TIME_W-1:0] time_reg;

  always_ff @(posedge core_clk) begin
    if (core_rst) begin
      time_reg <= '0;
    end else begin
      time_reg <= time_reg + 1'b1;
    end
  end

  // A first word leaves the check stage the cycle after its pop
  wire check_first = cfg_row_gang ? gang_emit && gang_first : start_kept;

  // Stamp a first word with the count of its cycle in the check stage
  a_stamp_at_pop :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && m_row_first |-> $past(
      check_first, STAGES + 1
  ) && m_row_stamp == $past(
      time_reg, STAGES + 1
  ));

  // Decide a port packet under the enable of its header's pop cycle
  // A port row takes the setting at every header pop, because the check
  // stage then leaves no packet open.
  a_stamped_port :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      m_row_valid && m_row_first && !$past(
      cfg_row_gang, STAGES + 1
  ) |-> m_row_stamped == $past(
      cfg_stamp_residence, STAGES + 2
  ));

  // Keep the residence setting each header was judged under
  logic judged_residence_reg;

  always_ff @(posedge core_clk) begin
    if (hdr_load) begin
      judged_residence_reg <= residence_next;
    end
  end

  // A gang lane takes the leader's decision with its first beat
  a_stamped_gang_leader :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      cfg_row_gang && cfg_lane == 2'd0 && gang_emit && gang_first |-> gang_stamped == $past(
      judged_residence_reg
  ));

  // Bound the leader's decision by its enables since the last first beat
  // A gang header is judged under a setting taken no earlier than the pop
  // of the previous first beat, so its flag is a value that the enable held
  // between that pop and its own. The row's setting is 0 after reset.
  logic window_on_reg;
  logic window_off_reg;
  logic enable_last_reg;

  always_ff @(posedge core_clk) begin
    enable_last_reg <= cfg_stamp_residence;
    if (core_rst) begin
      window_on_reg  <= 1'b0;
      window_off_reg <= 1'b1;
    end else if (cfg_row_gang && gang_emit && gang_first) begin
      window_on_reg  <= enable_last_reg || cfg_stamp_residence;
      window_off_reg <= !enable_last_reg || !cfg_stamp_residence;
    end else begin
      window_on_reg  <= window_on_reg || cfg_stamp_residence;
      window_off_reg <= window_off_reg || !cfg_stamp_residence;
    end
  end

  a_stamped_gang_window :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed)
      cfg_row_gang && cfg_lane == 2'd0 && gang_emit && gang_first |->
      (gang_stamped ? window_on_reg : window_off_reg));

endmodule

bind mcq_ingress_core mcq_ingress_core_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_ingress_core_check (
    .core_clk           (core_clk),
    .core_rst           (core_rst),
    .cfg_row_gang       (cfg_row_gang),
    .open_next          (open_next),
    .drop_next          (drop_next),
    .block_reg          (block_reg),
    .cfg_lane           (cfg_lane),
    .hdr_load           (hdr_load),
    .plane_id_next      (plane_id_next),
    .plane_check_next   (plane_check_next),
    .in_plane           (in_data_reg[`MCQ_HDR_PLANE_LSB+:`MCQ_HDR_PLANE_W]),
    .start_kept         (start_kept),
    .head_plane         (gang_head_data[`MCQ_HDR_PLANE_LSB+:`MCQ_HDR_PLANE_W]),
    .gang_emit          (gang_emit),
    .gang_first         (gang_first),
    .cfg_stamp_residence(cfg_stamp_residence),
    .residence_next     (residence_next),
    .gang_stamped       (gang_stamped),
    .m_row_valid        (m_row_valid),
    .m_row_first        (m_row_first),
    .m_row_stamp        (m_row_stamp),
    .m_row_stamped      (m_row_stamped)
);
