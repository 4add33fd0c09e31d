// Ingress check stage assertions

`include "mcq_defs.vh"

module mcq_ingress_core_check #(
    parameter NUM_PORTS = 32
) (
    input wire                   core_clk,
    input wire                   core_rst,
    input wire                   cfg_row_gang,
    input wire                   open_reg,
    input wire                   drop_reg,
    input wire [NUM_PORTS/4-1:0] block_reg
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
      !cfg_row_gang && (open_reg || drop_reg) |=> block_reg == $past(block_reg));

endmodule

bind mcq_ingress_core mcq_ingress_core_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_ingress_core_check (
    .core_clk    (core_clk),
    .core_rst    (core_rst),
    .cfg_row_gang(cfg_row_gang),
    .open_reg    (open_reg),
    .drop_reg    (drop_reg),
    .block_reg   (block_reg)
);
