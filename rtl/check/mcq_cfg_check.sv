// Register port checker

`include "mcq_defs.vh"

module mcq_cfg_check (
    input wire clk,
    input wire rst,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pready
);

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // At most three wait states once out of reset
  a_wait_bound :
  assert property (@(posedge clk) disable iff (rst || !armed)
      s_apb_psel && s_apb_penable && !s_apb_pready [*3] |=> s_apb_pready);

endmodule

bind mcq_cfg mcq_cfg_check u_mcq_cfg_check (
    .clk          (clk),
    .rst          (rst),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready (s_apb_pready)
);
