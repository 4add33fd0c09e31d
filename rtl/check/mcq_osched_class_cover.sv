// Class pick cover points

module mcq_osched_class_cover (
    input wire       clk,
    input wire       rst,
    input wire       s_take,
    input wire       choice_refill_reg,
    input wire [2:0] choice_shift_reg
);

  // Arm the covers after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // Deficit refills of one round and of more than one
  c_refill_one_round :
  cover property (@(posedge clk) disable iff (rst || !armed)
      s_take && choice_refill_reg && choice_shift_reg == 3'd0);

  c_refill_many_rounds :
  cover property (@(posedge clk) disable iff (rst || !armed)
      s_take && choice_refill_reg && choice_shift_reg != 3'd0);

endmodule

bind mcq_osched_class mcq_osched_class_cover u_mcq_osched_class_cover (
    .clk              (clk),
    .rst              (rst),
    .s_take           (s_take),
    .choice_refill_reg(choice_refill_reg),
    .choice_shift_reg (choice_shift_reg)
);
