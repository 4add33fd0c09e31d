// Crosspoint age guard checker

`include "mcq_defs.vh"

module mcq_xpoint_guard_check (
    input wire                      clk,
    input wire                      rst,
    input wire                      s_age_tick,
    input wire [`MCQ_XP_USED_W-1:0] held_reg,
    input wire [`MCQ_XP_USED_W-1:0] last_reg,
    input wire [`MCQ_XP_USED_W-1:0] before_reg
);

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // Packets held at a tick are a part of those held at the tick after it
  a_counts_nested :
  assert property (@(posedge clk) disable iff (rst || !armed)
      before_reg <= last_reg && last_reg <= held_reg);

  // Packets held across two ticks
  c_guard_aged :
  cover property (@(posedge clk) disable iff (rst || !armed) s_age_tick && last_reg != '0);

endmodule

bind mcq_xpoint_guard mcq_xpoint_guard_check u_mcq_xpoint_guard_check (
    .clk       (clk),
    .rst       (rst),
    .s_age_tick(s_age_tick),
    .held_reg  (held_reg),
    .last_reg  (last_reg),
    .before_reg(before_reg)
);
