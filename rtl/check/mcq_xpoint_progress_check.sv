// Crosspoint head progress checker

`include "mcq_defs.vh"

module mcq_xpoint_progress_check (
    input wire                    clk,
    input wire                    rst,
    input wire                    class_head_complete,
    input wire                    s_cmd_valid,
    input wire [`MCQ_CLASS_W-1:0] s_cmd_class,
    input wire                    m_dep_valid,
    input wire [`MCQ_CLASS_W-1:0] m_dep_class,
    input wire                    m_evt_desc_uncorr,
    input wire                    s_apply,
    input wire                    s_drain_discard,
    input wire                    cfg_out_enable,
    input wire                    m_axis_tready,
    input wire                    gang_column,
    input wire                    leader
);

  localparam WAIT_W = 12;

  // Wait bound of a complete class 0 head, in core cycles
  // Pipeline of 8, then the packet in progress, the next register and one
  // packet per other row at 5/4 core cycles per link word plus two, then 16
  // egress words queued before tready rose.
  localparam WORD_CYCLES = (`MCQ_MAX_WORDS * 5 + 3) / 4 + 2;
  localparam BOUND = 8 + (`MCQ_NUM_PORTS + 1) * WORD_CYCLES + (`MCQ_EG_FIFO_DEPTH * 5 + 3) / 4;

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // Follow the class 0 head
  // A descriptor error stops the crosspoint's pushes until a drain clears
  // it, so the bound does not apply there. A member of a gang set follows
  // its leader, whose head is bounded, and never learns of its stop. The
  // bound is not checked in the columns of an output gang, because a column
  // sees only its own lane's tready and any held lane stops the gang.
  logic              started_reg;
  logic              stopped_reg;
  logic [WAIT_W-1:0] wait_reg;
  wire               command_here;
  wire               depart_here;
  wire               waiting;

  assign command_here = s_cmd_valid && s_cmd_class == '0;
  assign depart_here = m_dep_valid && m_dep_class == '0;
  assign waiting = leader && !gang_column && class_head_complete && !started_reg && !command_here &&
      !stopped_reg && !s_drain_discard;

  always_ff @(posedge clk) begin
    if (rst || s_apply) begin
      started_reg <= 1'b0;
      stopped_reg <= 1'b0;
      wait_reg    <= '0;
    end else begin
      started_reg <= (started_reg && !depart_here) || command_here;
      if (m_evt_desc_uncorr) begin
        stopped_reg <= 1'b1;
      end
      if (waiting && m_axis_tready && cfg_out_enable) begin
        wait_reg <= wait_reg + 1'b1;
      end else begin
        wait_reg <= '0;
      end
    end
  end

  a_progress :
  assert property (@(posedge clk) disable iff (rst || !armed) wait_reg < BOUND);

endmodule

// The output enable, tready and gang state are taken from the enclosing column
bind mcq_xpoint mcq_xpoint_progress_check u_progress_check (
    .clk                (clk),
    .rst                (rst),
    .class_head_complete(class_head_complete[0]),
    .s_cmd_valid        (s_cmd_valid),
    .s_cmd_class        (s_cmd_class),
    .m_dep_valid        (m_dep_valid),
    .m_dep_class        (m_dep_class),
    .m_evt_desc_uncorr  (m_evt_desc_uncorr),
    .s_apply            (s_apply),
    .s_drain_discard    (s_drain_discard),
    .cfg_out_enable     (mcq_column.cfg_out_enable),
    .m_axis_tready      (mcq_column.m_axis_tready),
    .gang_column        (mcq_column.cfg_col_gang),
    .leader             (leader)
);
