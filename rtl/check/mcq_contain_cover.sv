// Row drain cover points

`include "mcq_defs.vh"

module mcq_contain_cover #(
    parameter NUM_PORTS = 32
) (
    input wire                 clk,
    input wire                 rst,
    input wire                 s_drain_go,
    input wire                 s_drain_resume,
    input wire [NUM_PORTS-1:0] ctl_row_hold,
    input wire [NUM_PORTS-1:0] ctl_row_discard,
    input wire [NUM_PORTS-1:0] ctl_row_apply
);

  // Arm the covers after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // Remember the discard flag and the commands of the last cycle
  logic [NUM_PORTS-1:0] discard_reg;
  logic [NUM_PORTS-1:0] hold_reg;
  logic                 command_reg;

  always_ff @(posedge clk) begin
    discard_reg <= ctl_row_discard;
    hold_reg    <= ctl_row_hold;
    command_reg <= s_drain_go || s_drain_resume;
  end

  // Drain ends with and without discard
  c_drain_discard :
  cover property (@(posedge clk) disable iff (rst || !armed) (ctl_row_apply & discard_reg) != '0);

  c_drain_keep :
  cover property (@(posedge clk) disable iff (rst || !armed) (ctl_row_apply & ~discard_reg) != '0);

  // A hold released by a word in flight, with no command behind it
  c_drain_back_to_wait :
  cover property (@(posedge clk) disable iff (rst || !armed)
      (hold_reg & ~ctl_row_hold) != '0 && !command_reg);

endmodule

bind mcq_contain mcq_contain_cover #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_contain_cover (
    .clk            (clk),
    .rst            (rst),
    .s_drain_go     (s_drain_go),
    .s_drain_resume (s_drain_resume),
    .ctl_row_hold   (ctl_row_hold),
    .ctl_row_discard(ctl_row_discard),
    .ctl_row_apply  (ctl_row_apply)
);
