// Register port checker

`include "mcq_defs.vh"

module mcq_cfg_check #(
    parameter NUM_PORTS = 32
) (
    input wire                                             clk,
    input wire                                             rst,
    input wire                                             s_apb_psel,
    input wire                                             s_apb_penable,
    input wire                                             s_apb_pready,
    input wire                                             s_apb_pslverr,
    input wire                                             m_fwd_valid,
    input wire                                             forward_lost_reg,
    input wire                                             write_global_commit,
    input wire [            NUM_PORTS/`MCQ_GANG_LANES-1:0] drain_setup_group,
    input wire [            NUM_PORTS/`MCQ_GANG_LANES-1:0] gang_shadow_reg,
    input wire [            NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_active,
    input wire [            NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_next,
    input wire [            NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_block,
    input wire [            NUM_PORTS/`MCQ_GANG_LANES-1:0] ctl_gang_switch,
    input wire                                             ctl_drain_go,
    input wire [                   `MCQ_DRAIN_INDEX_W-1:0] ctl_drain_row,
    input wire [                            NUM_PORTS-1:0] cfg_in_enable,
    input wire [                            NUM_PORTS-1:0] cfg_out_enable,
    input wire [                NUM_PORTS*`MCQ_MODE_W-1:0] cfg_row_mode,
    input wire [NUM_PORTS*`MCQ_CLASSES*`MCQ_XP_ADDR_W-1:0] cfg_row_base,
    input wire [NUM_PORTS*`MCQ_CLASSES*`MCQ_XP_USED_W-1:0] cfg_row_size,
    input wire [                            NUM_PORTS-1:0] cfg_row_epoch,
    input wire [                            NUM_PORTS-1:0] cfg_row_apply,
    input wire [                            NUM_PORTS-1:0] cfg_col_ct_enable,
    input wire [        NUM_PORTS*`MCQ_COL_MODE_THR_W-1:0] cfg_col_ct_threshold,
    input wire [NUM_PORTS*`MCQ_CLASSES*`MCQ_QUANTUM_W-1:0] cfg_col_quanta,
    input wire [                            NUM_PORTS-1:0] cfg_col_mark_enable,
    input wire [           NUM_PORTS*`MCQ_MARK_THRS_W-1:0] cfg_col_mark_threshold,
    input wire                                             write_col_commit,
    input wire [                  `MCQ_COMMIT_INDEX_W-1:0] commit_index,
    input wire [                            NUM_PORTS-1:0] gang_member,
    input wire [                            NUM_PORTS-1:0] col_mark_enable_shadow_reg,
    input wire [           NUM_PORTS*`MCQ_MARK_THRS_W-1:0] col_mark_threshold_shadow_reg,
    input wire [                            NUM_PORTS-1:0] row_pending_reg,
    input wire                                             cfg_stamp_residence
);

  localparam LANES = `MCQ_GANG_LANES;
  localparam GANGS = NUM_PORTS / LANES;
  localparam MODE_W = `MCQ_MODE_W;
  localparam BASE_W = `MCQ_CLASSES * `MCQ_XP_ADDR_W;
  localparam SIZE_W = `MCQ_CLASSES * `MCQ_XP_USED_W;
  localparam THR_W = `MCQ_COL_MODE_THR_W;
  localparam QUANTA_W = `MCQ_CLASSES * `MCQ_QUANTUM_W;
  localparam MARKS_W = `MCQ_MARK_THRS_W;

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // At most three wait states once out of reset
  a_wait_bound :
  assert property (@(posedge clk) disable iff (rst || !armed)
      s_apb_psel && s_apb_penable && !s_apb_pready [*3] |=> s_apb_pready);

  // A forwarded access cut by a reset ends without being sent again
  a_lost_forward :
  assert property (@(posedge clk) disable iff (rst || !armed)
      forward_lost_reg && s_apb_psel && s_apb_penable |-> s_apb_pready && !s_apb_pslverr &&
      !m_fwd_valid);

  // A commit blocks exactly the groups whose shadow bit differs from the state
  a_gang_commit :
  assert property (@(posedge clk) disable iff (rst || !armed) $past(
      write_global_commit
  ) |-> cfg_gang_block == ($past(
      gang_shadow_reg
  ) ^ cfg_gang_active));

  // Keep the last cycle's gang vectors
  logic [GANGS-1:0] active_last_reg;
  logic [GANGS-1:0] block_last_reg;
  logic [GANGS-1:0] switch_last_reg;
  logic             commit_last_reg;
  logic             residence_last_reg;

  always_ff @(posedge clk) begin
    active_last_reg    <= cfg_gang_active;
    block_last_reg     <= cfg_gang_block;
    switch_last_reg    <= ctl_gang_switch;
    commit_last_reg    <= write_global_commit;
    residence_last_reg <= cfg_stamp_residence;
  end

  // Residence stamping changes only with a global commit
  a_residence_commit :
  assert property (@(posedge clk) disable iff (rst || !armed)
      cfg_stamp_residence != residence_last_reg |-> commit_last_reg);

  // Keep the marking settings and their causes
  logic [NUM_PORTS-1:0] mark_enable_last_reg;
  logic [NUM_PORTS*MARKS_W-1:0] mark_threshold_last_reg;
  logic [1:0] column_commit_reg;
  logic [NUM_PORTS-1:0] member_last_reg;
  logic [NUM_PORTS-1:0] member_before_reg;

  always_ff @(posedge clk) begin
    mark_enable_last_reg    <= cfg_col_mark_enable;
    mark_threshold_last_reg <= cfg_col_mark_threshold;
    column_commit_reg       <= {column_commit_reg[0], write_col_commit};
    member_last_reg         <= gang_member;
    member_before_reg       <= member_last_reg;
  end

  genvar column;

  generate
    for (column = 0; column < NUM_PORTS; column = column + 1) begin : g_mark
      localparam [`MCQ_COMMIT_INDEX_W-1:0] COLUMN_INDEX = column[`MCQ_COMMIT_INDEX_W-1:0];

      // A column's own commit reaches its outputs one cycle after the apply
      a_mark_apply :
      assert property (@(posedge clk) disable iff (rst || !armed)
          write_col_commit && commit_index == COLUMN_INDEX ##1 !gang_member[column] |=>
          cfg_col_mark_enable[column] == $past(
          col_mark_enable_shadow_reg[column], 2
      ) && cfg_col_mark_threshold[column*MARKS_W+:MARKS_W] == $past(
          col_mark_threshold_shadow_reg[column*MARKS_W+:MARKS_W], 2
      ));

      // Marking settings change only after a column commit or a gang change
      a_mark_cause :
      assert property (@(posedge clk) disable iff (rst || !armed)
          cfg_col_mark_enable[column] != mark_enable_last_reg[column] ||
          cfg_col_mark_threshold[column*MARKS_W+:MARKS_W] !=
          mark_threshold_last_reg[column*MARKS_W+:MARKS_W] |->
          column_commit_reg[1] || member_last_reg[column] != member_before_reg[column]);
    end
  endgenerate

  genvar gang;
  genvar lane;

  generate
    for (gang = 0; gang < GANGS; gang = gang + 1) begin : g_gang
      localparam integer LEADER = gang * LANES;

      // State changes only on a switch of a pending group
      a_gang_state :
      assert property (@(posedge clk) disable iff (rst || !armed)
          cfg_gang_active[gang] != active_last_reg[gang] |->
          switch_last_reg[gang] && block_last_reg[gang]);

      // Block changes only on a commit or a switch
      a_gang_block :
      assert property (@(posedge clk) disable iff (rst || !armed)
          cfg_gang_block[gang] != block_last_reg[gang] |->
          commit_last_reg || switch_last_reg[gang]);

      // A switch ends the change and applies the four rows a cycle later
      a_gang_switch_done :
      assert property (@(posedge clk) disable iff (rst || !armed)
          ctl_gang_switch[gang] && cfg_gang_block[gang] && !write_global_commit &&
          !drain_setup_group[gang] |=>
          !cfg_gang_block[gang] ##1 cfg_row_apply[LEADER+:LANES] == '1);

      // A drain command in its setup phase holds the switch of its group
      a_gang_switch_held :
      assert property (@(posedge clk) disable iff (rst || !armed)
          drain_setup_group[gang] |=> cfg_gang_active[gang] == active_last_reg[gang]);

      // Members carry the leader's settings one cycle behind the gang state
      for (lane = 1; lane < LANES; lane = lane + 1) begin : g_member
        localparam integer PORT = LEADER + lane;
        localparam [`MCQ_DRAIN_INDEX_W-1:0] PORT_INDEX = PORT[`MCQ_DRAIN_INDEX_W-1:0];

        a_follow_row :
        assert property (@(posedge clk) disable iff (rst || !armed)
            active_last_reg[gang] |->
            cfg_row_mode[PORT*MODE_W+:MODE_W] == cfg_row_mode[LEADER*MODE_W+:MODE_W] &&
            cfg_row_base[PORT*BASE_W+:BASE_W] == cfg_row_base[LEADER*BASE_W+:BASE_W] &&
            cfg_row_size[PORT*SIZE_W+:SIZE_W] == cfg_row_size[LEADER*SIZE_W+:SIZE_W] &&
            cfg_row_epoch[PORT] == cfg_row_epoch[LEADER] &&
            cfg_row_apply[PORT] == cfg_row_apply[LEADER]);

        a_follow_column :
        assert property (@(posedge clk) disable iff (rst || !armed)
            active_last_reg[gang] |-> cfg_col_ct_enable[PORT] == cfg_col_ct_enable[LEADER] &&
            cfg_col_ct_threshold[PORT*THR_W+:THR_W] == cfg_col_ct_threshold[LEADER*THR_W+:THR_W] &&
            cfg_col_quanta[PORT*QUANTA_W+:QUANTA_W] == cfg_col_quanta[LEADER*QUANTA_W+:QUANTA_W] &&
            cfg_col_mark_enable[PORT] == cfg_col_mark_enable[LEADER] &&
            cfg_col_mark_threshold[PORT*MARKS_W+:MARKS_W] ==
            cfg_col_mark_threshold[LEADER*MARKS_W+:MARKS_W]);

        a_follow_enable :
        assert property (@(posedge clk) disable iff (rst || !armed)
            active_last_reg[gang] |-> cfg_in_enable[PORT] == cfg_in_enable[LEADER] &&
            cfg_out_enable[PORT] == cfg_out_enable[LEADER]);

        // Hold a member's row commit while ganged and apply it at the split
        a_member_held :
        assert property (@(posedge clk) disable iff (rst || !armed)
            cfg_gang_active[gang] && cfg_gang_next[gang] && row_pending_reg[PORT] |=>
            row_pending_reg[PORT]);

        a_member_split :
        assert property (@(posedge clk) disable iff (rst || !armed)
            cfg_gang_active[gang] && !cfg_gang_next[gang] |=> !row_pending_reg[PORT]);

        // No drain command reaches a member row
        a_member_drain :
        assert property (@(posedge clk) disable iff (rst || !armed)
            cfg_gang_active[gang] |-> !(ctl_drain_go && ctl_drain_row == PORT_INDEX));
      end
    end
  endgenerate

endmodule

bind mcq_cfg mcq_cfg_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_cfg_check (
    .clk                          (clk),
    .rst                          (rst),
    .s_apb_psel                   (s_apb_psel),
    .s_apb_penable                (s_apb_penable),
    .s_apb_pready                 (s_apb_pready),
    .s_apb_pslverr                (s_apb_pslverr),
    .m_fwd_valid                  (m_fwd_valid),
    .forward_lost_reg             (forward_lost_reg),
    .write_global_commit          (write_global_commit),
    .drain_setup_group            (drain_setup_group),
    .gang_shadow_reg              (gang_shadow_reg),
    .cfg_gang_active              (cfg_gang_active),
    .cfg_gang_next                (cfg_gang_next),
    .cfg_gang_block               (cfg_gang_block),
    .ctl_gang_switch              (ctl_gang_switch),
    .ctl_drain_go                 (ctl_drain_go),
    .ctl_drain_row                (ctl_drain_row),
    .cfg_in_enable                (cfg_in_enable),
    .cfg_out_enable               (cfg_out_enable),
    .cfg_row_mode                 (cfg_row_mode),
    .cfg_row_base                 (cfg_row_base),
    .cfg_row_size                 (cfg_row_size),
    .cfg_row_epoch                (cfg_row_epoch),
    .cfg_row_apply                (cfg_row_apply),
    .cfg_col_ct_enable            (cfg_col_ct_enable),
    .cfg_col_ct_threshold         (cfg_col_ct_threshold),
    .cfg_col_quanta               (cfg_col_quanta),
    .cfg_col_mark_enable          (cfg_col_mark_enable),
    .cfg_col_mark_threshold       (cfg_col_mark_threshold),
    .write_col_commit             (write_col_commit),
    .commit_index                 (commit_index),
    .gang_member                  (gang_member),
    .col_mark_enable_shadow_reg   (col_mark_enable_shadow_reg),
    .col_mark_threshold_shadow_reg(col_mark_threshold_shadow_reg),
    .row_pending_reg              (row_pending_reg),
    .cfg_stamp_residence          (cfg_stamp_residence)
);
