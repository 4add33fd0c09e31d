// Ingress gang lane cover points

module mcq_ingress_gang_cover (
    input wire       core_clk,
    input wire       core_rst,
    input wire       cfg_row_gang,
    input wire       step_start,
    input wire       step_resync,
    input wire       step_clear,
    input wire       step_close,
    input wire       start_kept,
    input wire       last_beat,
    input wire       seen_reg,
    input wire       lane_fill,
    input wire       lane_length,
    input wire       lane_loss,
    input wire [2:0] state_reg,
    input wire       all_ready,
    input wire       head_valid_reg
);

  localparam [2:0] LANE_DISCARD = 3'd3;
  localparam [2:0] LANE_ORPHAN = 3'd4;

  // Arm the covers after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (core_clk),
      .rst  (core_rst),
      .armed(armed)
  );

  wire live = cfg_row_gang && !core_rst && armed;

  // Lane events of a gang packet
  c_lane_short :
  cover property (@(posedge core_clk) live && start_kept && lane_length && !last_beat);

  c_lane_long :
  cover property (@(posedge core_clk) live && lane_length && last_beat && state_reg != LANE_DISCARD);

  c_lane_loss :
  cover property (@(posedge core_clk) live && lane_loss && !step_close);

  c_lane_discard :
  cover property (@(posedge core_clk) live && state_reg == LANE_DISCARD && head_valid_reg);

  // Input disable inside a packet
  c_close :
  cover property (@(posedge core_clk) live && step_close);

  // Realignment after a link reset
  c_resync :
  cover property (@(posedge core_clk) live && step_resync);

  c_orphan :
  cover property (@(posedge core_clk) live && state_reg == LANE_ORPHAN && head_valid_reg);

  c_seen_fill :
  cover property (@(posedge core_clk) live && step_start && seen_reg && lane_fill);

  c_clear :
  cover property (@(posedge core_clk) live && step_clear);

  // A lane waits for the others
  c_wait :
  cover property (@(posedge core_clk) live && head_valid_reg && !all_ready);

endmodule

bind mcq_ingress_gang mcq_ingress_gang_cover u_mcq_ingress_gang_cover (
    .core_clk      (core_clk),
    .core_rst      (core_rst),
    .cfg_row_gang  (cfg_row_gang),
    .step_start    (step_start),
    .step_resync   (step_resync),
    .step_clear    (step_clear),
    .step_close    (step_close),
    .start_kept    (start_kept),
    .last_beat     (last_beat),
    .seen_reg      (seen_reg),
    .lane_fill     (lane_fill),
    .lane_length   (lane_length),
    .lane_loss     (lane_loss),
    .state_reg     (state_reg),
    .all_ready     (all_ready),
    .head_valid_reg(head_valid_reg)
);
