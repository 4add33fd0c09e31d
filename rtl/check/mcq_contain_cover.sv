// Row drain cover points

`include "mcq_defs.vh"

module mcq_contain_cover #(
    parameter NUM_PORTS = 32
) (
    input wire                                 clk,
    input wire                                 rst,
    input wire                                 s_drain_go,
    input wire                                 s_drain_resume,
    input wire [                NUM_PORTS-1:0] ctl_row_hold,
    input wire [                NUM_PORTS-1:0] ctl_row_discard,
    input wire [                NUM_PORTS-1:0] ctl_row_apply,
    input wire [                NUM_PORTS-1:0] evt_drain_done,
    input wire [NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_active,
    input wire [NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_block,
    input wire                                 s_link_rst,
    input wire [NUM_PORTS/`MCQ_GANG_LANES-1:0] ctl_gang_switch
);

  localparam LANES = `MCQ_GANG_LANES;
  localparam GANGS = NUM_PORTS / LANES;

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
  logic                 link_rst_reg;

  always_ff @(posedge clk) begin
    discard_reg  <= ctl_row_discard;
    hold_reg     <= ctl_row_hold;
    command_reg  <= s_drain_go || s_drain_resume;
    link_rst_reg <= s_link_rst;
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

  genvar gang;

  generate
    for (gang = 0; gang < GANGS; gang = gang + 1) begin : g_gang
      localparam integer FIRST = gang * LANES;

      // Switches both ways, and a drain of a whole gang
      c_gang_join :
      cover property (@(posedge clk) disable iff (rst || !armed)
          ctl_gang_switch[gang] && !cfg_gang_active[gang]);

      c_gang_split :
      cover property (@(posedge clk) disable iff (rst || !armed)
          ctl_gang_switch[gang] && cfg_gang_active[gang]);

      c_gang_drain_done :
      cover property (@(posedge clk) disable iff (rst || !armed)
          evt_drain_done[FIRST] && cfg_gang_active[gang]);

      // A switch window broken off by a late word, with no command or link reset behind it
      c_gang_window_abort :
      cover property (@(posedge clk) disable iff (rst || !armed)
          cfg_gang_block[gang] && !cfg_gang_active[gang] && hold_reg[FIRST] &&
          !ctl_row_hold[FIRST] && !command_reg && !link_rst_reg);

      // Remember a window broken off by the link reset until the change ends
      logic restarted_reg;

      always_ff @(posedge clk) begin
        if (rst || !cfg_gang_block[gang]) begin
          restarted_reg <= 1'b0;
        end else if (hold_reg[FIRST] && !ctl_row_hold[FIRST] && link_rst_reg) begin
          restarted_reg <= 1'b1;
        end
      end

      // A switch after a window that the link reset restarted
      c_gang_link_reset_restart :
      cover property (@(posedge clk) disable iff (rst || !armed)
          ctl_gang_switch[gang] && restarted_reg);
    end
  endgenerate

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
    .ctl_row_apply  (ctl_row_apply),
    .evt_drain_done (evt_drain_done),
    .cfg_gang_active(cfg_gang_active),
    .cfg_gang_block (cfg_gang_block),
    .s_link_rst     (s_link_rst),
    .ctl_gang_switch(ctl_gang_switch)
);
