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
    input wire                           cfg_stamp_source,
    input wire                           s_meta_valid,
    input wire                           s_meta_first,
    input wire                           s_meta_filler,
    input wire                           s_meta_pad,
    input wire [  $clog2(NUM_PORTS)-1:0] s_meta_row,
    input wire [        `MCQ_WORD_W-1:0] decoded,
    input wire [        `MCQ_TIME_W-1:0] tree_stamp,
    input wire                           tree_stamped,
    input wire                           tree_aged,
    input wire                           tree_marked,
    input wire [        `MCQ_WORD_W+2:0] entry_reg,
    input wire                           m_evt_packet_out,
    input wire                           m_evt_res_valid,
    input wire [       `MCQ_STAMP_W-1:0] m_evt_res_time,
    input wire                           m_evt_congested,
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


  localparam ROW_W = $clog2(NUM_PORTS);
  localparam SOURCE_LSB = `MCQ_HDR_SOURCE_LSB;
  localparam SOURCE_W = `MCQ_HDR_SOURCE_W;
  localparam WORD_W = `MCQ_WORD_W;
  localparam ENTRY_FIRST = WORD_W;
  localparam TIME_W = `MCQ_TIME_W;
  localparam STAMP_W = `MCQ_STAMP_W;
  localparam RES_LSB = `MCQ_HDR_RES_LSB;
  localparam RES_W = `MCQ_HDR_RES_W;
  localparam MARK_BIT = `MCQ_HDR_MARK_BIT;
  localparam [TIME_W-1:0] RES_LIMIT = 1 << STAMP_W;
  localparam [TIME_W-1:0] GUARD_LIMIT = 1 << `MCQ_AGE_BIT;

  // Delay from the read command to the egress entry
  localparam ENTRY_DELAY = `MCQ_XP_RD_LAT + `MCQ_TREE_STAGES + 1;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_DISCARD = 2'd2;

  // Follow each header read to its egress entry
  // A header read by a port column or by lane 0 of an output gang is
  // stamped when stamping is on at its read command.
  wire lane_header = !(cfg_gang && cfg_lane != 2'd0);
  wire header_read = s_meta_valid && s_meta_first && !s_meta_filler && !s_meta_pad;
  wire stamp_decided = cfg_stamp_source && lane_header;
  wire [ENTRY_DELAY-1:0] header_pipe;
  wire [ENTRY_DELAY-1:0] stamp_pipe;
  wire [ENTRY_DELAY*ROW_W-1:0] row_pipe;
  wire [ENTRY_DELAY*TIME_W-1:0] time_pipe;

  logic [ENTRY_DELAY-1:0] header_reg;
  logic [ENTRY_DELAY-1:0] stamp_reg;
  logic [ENTRY_DELAY*ROW_W-1:0] row_reg;
  logic [ENTRY_DELAY*TIME_W-1:0] command_time_reg;
  logic [WORD_W-1:0] decoded_reg;
  logic [TIME_W-1:0] stamp_read_reg;
  logic stamped_read_reg;
  logic aged_read_reg;
  logic marked_read_reg;
  logic [TIME_W-1:0] time_reg;

  assign header_pipe = {header_reg[ENTRY_DELAY-2:0], header_read};
  assign stamp_pipe = {stamp_reg[ENTRY_DELAY-2:0], stamp_decided};
  assign row_pipe = {row_reg[(ENTRY_DELAY-1)*ROW_W-1:0], s_meta_row};
  assign time_pipe = {command_time_reg[(ENTRY_DELAY-1)*TIME_W-1:0], time_reg};

  // Count core cycles from the core reset, as every ingress does
  always_ff @(posedge core_clk) begin
    if (core_rst) begin
      header_reg <= '0;
      time_reg   <= '0;
    end else begin
      header_reg <= header_pipe;
      time_reg   <= time_reg + 1'b1;
    end
    stamp_reg        <= stamp_pipe;
    row_reg          <= row_pipe;
    command_time_reg <= time_pipe;
    decoded_reg      <= decoded;
    stamp_read_reg   <= tree_stamp;
    stamped_read_reg <= tree_stamped;
    aged_read_reg    <= tree_aged;
    marked_read_reg  <= tree_marked;
  end

  wire entry_header = write_reg && entry_reg[ENTRY_FIRST] && header_reg[ENTRY_DELAY-1];
  wire entry_source = entry_header && stamp_reg[ENTRY_DELAY-1];
  wire entry_residence = entry_header && lane_header && stamped_read_reg;
  wire entry_marked = entry_header && lane_header && marked_read_reg;
  wire [ROW_W-1:0] entry_row = row_reg[(ENTRY_DELAY-1)*ROW_W+:ROW_W];

  // Take the residence from the command cycle and the stamp as read
  wire [TIME_W-1:0] entry_time = command_time_reg[(ENTRY_DELAY-1)*TIME_W+:TIME_W];
  wire entry_aged = aged_read_reg;
  wire [TIME_W-1:0] residence = entry_time - stamp_read_reg;
  wire saturate = entry_aged || residence >= RES_LIMIT;
  wire [STAMP_W-1:0] expected_residence = saturate ? `MCQ_RES_SATURATED : residence[STAMP_W-1:0];

  logic [SOURCE_W-1:0] expected_source;
  logic [WORD_W-1:0] expected_header;

  always_comb begin
    expected_source = '0;
    expected_source[ROW_W-1:0] = entry_row;
    expected_header = decoded_reg;
    if (entry_source) begin
      expected_header[SOURCE_LSB+:SOURCE_W] = expected_source;
    end
    if (entry_residence) begin
      expected_header[RES_LSB+:RES_W] = expected_residence;
    end
    if (entry_marked) begin
      expected_header[MARK_BIT] = 1'b1;
    end
  end

  // A stamped or marked header carries its switch fields and every other bit
  // as corrected
  a_header_stamped :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0)
      entry_source || entry_residence || entry_marked |-> entry_reg[WORD_W-1:0] == expected_header);

  // A header read while stamping and marking are off leaves as corrected
  a_header_unstamped :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0)
      entry_header && !entry_source && !entry_residence && !entry_marked |->
      entry_reg[WORD_W-1:0] == decoded_reg);

  // The delivered mark is the sender's bit or the switch's mark
  a_header_mark :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0)
      entry_header |-> entry_reg[MARK_BIT] == (decoded_reg[MARK_BIT] || entry_marked));

  // One congestion event per header that the switch marked
  a_congested_event :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0)
      m_evt_congested == (m_evt_res_valid && marked_read_reg));

  c_header_marked :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed_0) entry_marked);

  // A sender's mark kept on a header that the switch left unmarked
  c_header_mark_kept :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed_0)
      entry_header && !entry_marked && decoded_reg[MARK_BIT]);

  // An aged packet or a residence past 16 bits reads all ones, however long
  a_residence_saturated :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0)
      m_evt_res_valid && saturate |-> m_evt_res_time == `MCQ_RES_SATURATED);

  a_residence_exact :
  assert property (@(posedge core_clk) disable iff (core_rst || !armed_0)
      m_evt_res_valid && !saturate |-> m_evt_res_time == residence[STAMP_W-1:0]);

  c_header_stamped :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed_0) entry_source);

  c_header_residence :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed_0) entry_residence);

  c_residence_aged :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed_0)
      m_evt_res_valid && entry_aged);

  // A residence that saturates by its value alone, below the age guard
  c_residence_saturated :
  cover property (@(posedge core_clk) disable iff (core_rst || !armed_0)
      m_evt_res_valid && !entry_aged && residence >= RES_LIMIT && residence < GUARD_LIMIT);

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
      cfg_gang && cfg_lane != 2'd0 |-> !m_evt_packet_out && !m_evt_res_valid && !m_evt_congested);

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
    .cfg_stamp_source(cfg_stamp_source),
    .s_meta_valid    (s_meta_valid),
    .s_meta_first    (s_meta_first),
    .s_meta_filler   (s_meta_filler),
    .s_meta_pad      (s_meta_pad),
    .s_meta_row      (s_meta_row),
    .decoded         (decoded),
    .tree_stamp      (tree_stamp),
    .tree_stamped    (tree_stamped),
    .tree_aged       (tree_aged),
    .tree_marked     (tree_marked),
    .entry_reg       (entry_reg),
    .m_evt_packet_out(m_evt_packet_out),
    .m_evt_res_valid (m_evt_res_valid),
    .m_evt_res_time  (m_evt_res_time),
    .m_evt_congested (m_evt_congested),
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
