// Column read checker

`include "mcq_defs.vh"

module mcq_colread_check #(
    parameter NUM_PORTS = 32
) (
    input wire                           core_clk,
    input wire                           core_rst,
    input wire [          NUM_PORTS-1:0] s_rd_valid,
    input wire                           meta_rd_valid,
    input wire                           meta_rd_filler,
    input wire                           cfg_gang,
    input wire [                    1:0] cfg_lane,
    input wire                           m_evt_packet_out,
    input wire                           m_evt_res_valid,
    input wire                           write_reg,
    input wire                           fifo_full,
    input wire [`MCQ_EG_FIFO_ADDR_W+1:0] freed,
    input wire                           link_clk,
    input wire                           link_rst,
    input wire                           link_core_rst,
    input wire [        `MCQ_WORD_W-1:0] m_axis_tdata,
    input wire                           m_axis_tvalid,
    input wire                           m_axis_tready,
    input wire                           m_axis_tlast,
    input wire                           m_axis_tuser,
    input wire [                    1:0] state_reg,
    input wire                           fifo_empty,
    input wire                           head_first,
    input wire                           out_valid_reg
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

  wire armed_2;

  mcq_check_arm u_arm_2 (
      .clk  (link_clk),
      .rst  (link_rst),
      .armed(armed_2)
  );


  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_DISCARD = 2'd2;

  // One crosspoint answers per cycle
  a_read_onehot :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0) $onehot0(s_rd_valid));

  // Read data arrives with its delayed metadata
  // A filler entry has metadata and no read
  a_read_aligned :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0)
      (s_rd_valid != '0) == (meta_rd_valid && !meta_rd_filler));

  // Members of an output gang leave the packet events to the leader
  a_member_silent :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0)
      cfg_gang && cfg_lane != 2'd0 |-> !m_evt_packet_out && !m_evt_res_valid);

  // The scheduler's credits keep the egress FIFO from overflowing
  a_no_write_full :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0) write_reg |-> !fifo_full);

  a_return_range :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0) freed <= 3);

  // No gap inside an egress packet
  a_no_gap :
  assert property (@(posedge link_clk) disable iff (link_rst || link_core_rst || !armed_1)
      m_axis_tvalid && m_axis_tready && !m_axis_tlast |=> m_axis_tvalid);

  // Hold the word until it is taken
  // A core reset replaces a held word with the filler, so it is exempt.
  a_axis_stable :
  assert property (@(posedge link_clk) disable iff (link_rst || link_core_rst || !armed_2)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  // Packets start at a first word
  a_idle_first :
  assert property (@(posedge link_clk) disable iff (link_rst || link_core_rst || !armed_1)
      state_reg == STATE_IDLE && !fifo_empty |-> head_first);

  // Both resets drop the port register, filler included
  a_both_resets_clear :
  assert property (@(posedge link_clk) disable iff (!armed_2)
      link_rst && link_core_rst |=> !out_valid_reg && state_reg == STATE_DISCARD);

  c_both_resets :
  cover property (@(posedge link_clk) disable iff (!armed_2) link_rst && link_core_rst);

  c_tready_low :
  cover property (@(posedge link_clk) disable iff (link_rst || !armed_2) m_axis_tvalid && !m_axis_tready);

endmodule

bind mcq_colread mcq_colread_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_colread_check (
    .core_clk        (core_clk),
    .core_rst        (core_rst),
    .s_rd_valid      (s_rd_valid),
    .meta_rd_valid   (meta_rd_valid),
    .meta_rd_filler  (meta_rd_data[3]),
    .cfg_gang        (cfg_gang),
    .cfg_lane        (cfg_lane),
    .m_evt_packet_out(m_evt_packet_out),
    .m_evt_res_valid (m_evt_res_valid),
    .write_reg       (write_reg),
    .fifo_full       (fifo_full),
    .freed           (freed),
    .link_clk        (link_clk),
    .link_rst        (link_rst),
    .link_core_rst   (link_core_rst),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tlast    (m_axis_tlast),
    .m_axis_tuser    (m_axis_tuser),
    .state_reg       (state_reg),
    .fifo_empty      (fifo_empty),
    .head_first      (head_first),
    .out_valid_reg   (out_valid_reg)
);
