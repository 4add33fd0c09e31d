// Checker arming after the first reset

module mcq_check_arm (
    input  wire clk,
    input  wire rst,
    output wire armed
);

  // Arm once the reset has been high for four cycles in a row
  // The synchronized resets are unknown for their first few cycles, so a
  // check is armed only after a real reset. The registers start at zero
  // because checkers only run in simulation.
  /* verilator lint_off PROCASSINIT */
  logic       armed_reg = 1'b0;
  logic [3:0] reset_seen_reg = 4'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    reset_seen_reg <= {reset_seen_reg[2:0], rst};
    if (&reset_seen_reg) begin
      armed_reg <= 1'b1;
    end
  end

  assign armed = armed_reg;

endmodule
