// Credit unit checker

`include "mcq_defs.vh"

module mcq_credit_check (
    input wire                           core_clk,
    input wire                           core_rst,
    input wire                           build_now,
    input wire                           fifo_full,
    input wire                           pick_sweep_reg,
    input wire [`MCQ_CREDIT_GROUP_W-1:0] pick_group_reg,
    input wire [`MCQ_CREDIT_GROUP_W-1:0] last_group,
    input wire                           link_clk,
    input wire                           link_rst,
    input wire                           link_core_rst,
    input wire [      `MCQ_CREDIT_W-1:0] m_credit_tdata,
    input wire                           m_credit_tvalid,
    input wire                           m_credit_tready
);

  // Arm the checks after the first reset
  wire armed_0;

  mcq_check_arm u_arm_0 (
      .clk  (core_clk),
      .rst  (core_rst),
      .armed(armed_0)
  );

  wire armed_1;

  mcq_check_arm u_arm_1 (
      .clk  (link_clk),
      .rst  (link_rst || link_core_rst),
      .armed(armed_1)
  );


  // Remember whether the last word was a changed pick
  logic last_changed_reg;

  always_ff @(posedge core_clk) begin
    if (core_rst) begin
      last_changed_reg <= 1'b0;
    end else if (build_now) begin
      last_changed_reg <= !pick_sweep_reg;
    end
  end

  // No write when full
  a_no_write_full :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0) build_now |-> !fifo_full);

  // Sweep word at least every other word
  a_sweep_every_other :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0)
      build_now && last_changed_reg |-> pick_sweep_reg);

  // Only groups of the current mode are sent
  a_group_in_range :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0)
      build_now |-> pick_group_reg <= last_group);

  // Keep the previous sideband word
  // The word is compared against an explicit register, as in the top-level
  // checker, to keep clear of the simulator's $past sampling.
  logic                     credit_stall_reg;
  logic [`MCQ_CREDIT_W-1:0] credit_data_reg;

  always_ff @(posedge link_clk) begin
    credit_stall_reg <= m_credit_tvalid && !m_credit_tready && !link_rst && !link_core_rst;
    credit_data_reg  <= m_credit_tdata;
  end

  // Sideband word held until taken
  a_credit_stable :
  assert property (@(posedge link_clk) disable iff (link_rst || link_core_rst || !armed_1)
      credit_stall_reg |-> m_credit_tvalid && m_credit_tdata == credit_data_reg);

  c_changed_pick :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed_0) build_now && !pick_sweep_reg);

  c_full :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed_0) fifo_full);

endmodule

bind mcq_credit mcq_credit_check u_mcq_credit_check (
    .core_clk       (core_clk),
    .core_rst       (core_rst),
    .build_now      (build_now),
    .fifo_full      (fifo_full),
    .pick_sweep_reg (pick_sweep_reg),
    .pick_group_reg (pick_group_reg),
    .last_group     (last_group),
    .link_clk       (link_clk),
    .link_rst       (link_rst),
    .link_core_rst  (link_core_rst),
    .m_credit_tdata (m_credit_tdata),
    .m_credit_tvalid(m_credit_tvalid),
    .m_credit_tready(m_credit_tready)
);
