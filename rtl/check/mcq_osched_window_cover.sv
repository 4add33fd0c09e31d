// Scheduler window cover points

`include "mcq_defs.vh"

module mcq_osched_window_cover (
    input wire                      clk,
    input wire                      rst,
    input wire [`MCQ_WIN_DEPTH-1:0] valid_reg
);

  // Arm the covers after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  c_window_full :
  cover property (@(posedge clk) disable iff (rst || !armed) &valid_reg);

endmodule

bind mcq_osched_window mcq_osched_window_cover u_mcq_osched_window_cover (
    .clk      (clk),
    .rst      (rst),
    .valid_reg(valid_reg)
);
