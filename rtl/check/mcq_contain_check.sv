// Row drain and gang switch checker

`include "mcq_defs.vh"

module mcq_contain_check #(
    parameter NUM_PORTS = 32
) (
    input wire                                 clk,
    input wire                                 rst,
    input wire                                 s_drain_go,
    input wire [       `MCQ_DRAIN_INDEX_W-1:0] s_drain_row,
    input wire                                 s_drain_resume,
    input wire [                NUM_PORTS-1:0] s_ingress_idle,
    input wire [                NUM_PORTS-1:0] s_dep_idle,
    input wire [      NUM_PORTS*NUM_PORTS-1:0] s_column_empty,
    input wire [                NUM_PORTS-1:0] ctl_row_hold,
    input wire [                NUM_PORTS-1:0] ctl_row_discard,
    input wire [                NUM_PORTS-1:0] ctl_row_apply,
    input wire [                NUM_PORTS-1:0] evt_drain_done,
    input wire                                 ctl_hol_tick,
    input wire [NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_active,
    input wire [NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_block,
    input wire [                NUM_PORTS-1:0] s_gang_ack,
    input wire                                 s_link_rst,
    input wire [NUM_PORTS/`MCQ_GANG_LANES-1:0] ctl_gang_switch
);

  // Shortest empty run before an apply
  // The two reduction stages and the confirm window come before the apply, so
  // every term must have been empty for at least the window.
  localparam integer RUN_W = 8;
  localparam [RUN_W-1:0] EMPTY_RUN = `MCQ_DRAIN_CONFIRM;
  localparam [RUN_W-1:0] GANG_RUN = `MCQ_GANG_CONFIRM;
  localparam LANES = `MCQ_GANG_LANES;
  localparam GANGS = NUM_PORTS / LANES;
  localparam integer LANE_MASK_VALUE = LANES - 1;
  localparam [`MCQ_DRAIN_INDEX_W-1:0] LANE_MASK = LANE_MASK_VALUE[`MCQ_DRAIN_INDEX_W-1:0];

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // Space the head-of-line ticks
  logic [`MCQ_TICK_W:0] tick_gap_reg;
  logic                 tick_seen_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      tick_gap_reg  <= '0;
      tick_seen_reg <= 1'b0;
    end else if (ctl_hol_tick) begin
      tick_gap_reg  <= '0;
      tick_seen_reg <= 1'b1;
    end else if (!tick_gap_reg[`MCQ_TICK_W]) begin
      tick_gap_reg <= tick_gap_reg + 1'b1;
    end
  end

  a_tick_spacing :
  assert property (@(posedge clk) disable iff (rst || !armed)
      ctl_hol_tick && tick_seen_reg |-> tick_gap_reg == `MCQ_TIMEOUT_TICK - 1);

  // Count the cycles since the link reset was last seen
  logic [RUN_W-1:0] link_run_reg;

  always_ff @(posedge clk) begin
    if (rst || s_link_rst) begin
      link_run_reg <= '0;
    end else if (link_run_reg != '1) begin
      link_run_reg <= link_run_reg + 1'b1;
    end
  end

  genvar row;
  genvar column;
  genvar gang;
  genvar lane;

  // Every term of each row, and every crosspoint of each column
  logic [NUM_PORTS-1:0] row_all_empty;
  logic [NUM_PORTS-1:0] column_all_empty;
  logic [NUM_PORTS-1:0] in_drain_reg;

  generate
    for (column = 0; column < NUM_PORTS; column = column + 1) begin : g_column_empty
      assign column_all_empty[column] = &s_column_empty[column*NUM_PORTS+:NUM_PORTS];
    end

    for (row = 0; row < NUM_PORTS; row = row + 1) begin : g_row
      localparam [`MCQ_DRAIN_INDEX_W-1:0] ROW_INDEX = row[`MCQ_DRAIN_INDEX_W-1:0];
      wire member = cfg_gang_active[row/LANES] && row % LANES != 0;

      // Track the drains from the commands, leaving out member rows of a gang
      always_ff @(posedge clk) begin
        if (rst) begin
          in_drain_reg[row] <= 1'b0;
        end else if (s_drain_go && s_drain_row == ROW_INDEX && !member) begin
          in_drain_reg[row] <= !s_drain_resume;
        end
      end

      logic [NUM_PORTS-1:0] column_bits;

      for (column = 0; column < NUM_PORTS; column = column + 1) begin : g_column
        assign column_bits[column] = s_column_empty[column*NUM_PORTS+row];
      end

      // Count the cycles every term has been empty
      wire all_empty = s_ingress_idle[row] && s_dep_idle[row] && &column_bits;

      assign row_all_empty[row] = all_empty;
      logic [RUN_W-1:0] run_reg;

      always_ff @(posedge clk) begin
        if (rst || !all_empty) begin
          run_reg <= '0;
        end else if (run_reg != '1) begin
          run_reg <= run_reg + 1'b1;
        end
      end

      // Apply only after a full empty run, with the row held
      a_apply_empty :
      assert property (@(posedge clk) disable iff (rst || !armed)
          ctl_row_apply[row] |-> run_reg >= EMPTY_RUN && ctl_row_hold[row]);

      // Track a row drained and still held
      // The last value is kept in a register, because $past of a variable
      // declared inside this loop reads the first row's copy in Verilator.
      logic drained_reg;
      logic drained_last_reg;

      always_ff @(posedge clk) begin
        if (rst || !ctl_row_hold[row]) begin
          drained_reg <= 1'b0;
        end else if (evt_drain_done[row]) begin
          drained_reg <= 1'b1;
        end
        drained_last_reg <= drained_reg;
      end

      // Done only on an empty held row
      a_done_empty :
      assert property (@(posedge clk) disable iff (rst || !armed)
          evt_drain_done[row] |-> all_empty && ctl_row_hold[row] && !ctl_row_discard[row]);

      // Hold rises only on an idle ingress, so at a packet boundary
      a_hold_idle :
      assert property (@(posedge clk) disable iff (rst || !armed) $rose(
          ctl_row_hold[row]
      ) |-> $past(
          s_ingress_idle[row], 3
      ));

      // Done follows an apply
      a_done_after_apply :
      assert property (@(posedge clk) disable iff (rst || !armed) evt_drain_done[row] |-> $past(
          ctl_row_apply[row]
      ));

      c_drain_done :
      cover property (@(posedge clk) disable iff (rst || !armed) evt_drain_done[row]);

      c_confirm_abort :
      cover property (@(posedge clk) disable iff (rst || !armed) $fell(
          ctl_row_hold[row]
      ) && !drained_last_reg);
    end

    for (gang = 0; gang < GANGS; gang = gang + 1) begin : g_gang
      localparam integer FIRST = gang * LANES;
      localparam [`MCQ_DRAIN_INDEX_W-1:0] FIRST_INDEX = FIRST[`MCQ_DRAIN_INDEX_W-1:0];

      // Count the cycles each switch term has held, up to the last cycle
      wire gang_empty = &row_all_empty[FIRST+:LANES] && &column_all_empty[FIRST+:LANES];
      logic [RUN_W-1:0] block_run_reg;
      logic [RUN_W-1:0] ack_run_reg;
      logic [RUN_W-1:0] empty_run_reg;
      logic [RUN_W-1:0] empty_run_last_reg;

      always_ff @(posedge clk) begin
        if (rst || !cfg_gang_block[gang]) begin
          block_run_reg <= '0;
        end else if (block_run_reg != '1) begin
          block_run_reg <= block_run_reg + 1'b1;
        end
        if (rst || !(&s_gang_ack)) begin
          ack_run_reg <= '0;
        end else if (ack_run_reg != '1) begin
          ack_run_reg <= ack_run_reg + 1'b1;
        end
        if (rst || !gang_empty) begin
          empty_run_reg <= '0;
        end else if (empty_run_reg != '1) begin
          empty_run_reg <= empty_run_reg + 1'b1;
        end
        empty_run_last_reg <= empty_run_reg;
      end

      // Switch a blocked group only after the full window
      // Each term is checked as the unit samples it. The block is used as it
      // stands, the acknowledges through one register and the empty terms
      // through the two reduction stages. The last run is kept in a register
      // of its own for the same reason as the drained flag above.
      a_switch_window :
      assert property (@(posedge clk) disable iff (rst || !armed)
          ctl_gang_switch[gang] |-> cfg_gang_block[gang] && block_run_reg >= GANG_RUN - 1 &&
          ack_run_reg >= GANG_RUN && empty_run_last_reg >= GANG_RUN);

      // Never switch a group with a row in a drain, or with a drain command
      a_switch_no_drain :
      assert property (@(posedge clk) disable iff (rst || !armed)
          ctl_gang_switch[gang] |-> in_drain_reg[FIRST+:LANES] == '0 &&
          !(s_drain_go && (s_drain_row & ~LANE_MASK) == FIRST_INDEX));

      // Keep every switch clear of the link reset
      // The unit takes the reset as it stands, so a switch needs it low in
      // its own cycle and the 32 cycles before. No switch comes while the
      // reset is high, in the cycle it falls or in the 31 cycles after.
      a_switch_link_reset :
      assert property (@(posedge clk) disable iff (rst || !armed)
          ctl_gang_switch[gang] |-> !s_link_rst && link_run_reg >= GANG_RUN);

      // Hold the group's rows through the window
      a_switch_held :
      assert property (@(posedge clk) disable iff (rst || !armed)
          ctl_gang_switch[gang] |-> ctl_row_hold[FIRST+:LANES] == '1);

      // End a gang drain only with all four rows empty
      a_gang_done_empty :
      assert property (@(posedge clk) disable iff (rst || !armed)
          evt_drain_done[FIRST] && cfg_gang_active[gang] |-> &row_all_empty[FIRST+:LANES]);

      // Drive member rows from the leader's drain
      for (lane = 1; lane < LANES; lane = lane + 1) begin : g_member
        a_gang_drain_follow :
        assert property (@(posedge clk) disable iff (rst || !armed)
            cfg_gang_active[gang] |-> ctl_row_hold[FIRST+lane] == ctl_row_hold[FIRST] &&
            ctl_row_discard[FIRST+lane] == ctl_row_discard[FIRST] &&
            ctl_row_apply[FIRST+lane] == ctl_row_apply[FIRST] && !evt_drain_done[FIRST+lane]);
      end
    end
  endgenerate

endmodule

bind mcq_contain mcq_contain_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_contain_check (
    .clk            (clk),
    .rst            (rst),
    .s_drain_go     (s_drain_go),
    .s_drain_row    (s_drain_row),
    .s_drain_resume (s_drain_resume),
    .s_ingress_idle (s_ingress_idle),
    .s_dep_idle     (s_dep_idle),
    .s_column_empty (s_column_empty),
    .ctl_row_hold   (ctl_row_hold),
    .ctl_row_discard(ctl_row_discard),
    .ctl_row_apply  (ctl_row_apply),
    .evt_drain_done (evt_drain_done),
    .ctl_hol_tick   (ctl_hol_tick),
    .cfg_gang_active(cfg_gang_active),
    .cfg_gang_block (cfg_gang_block),
    .s_gang_ack     (s_gang_ack),
    .s_link_rst     (s_link_rst),
    .ctl_gang_switch(ctl_gang_switch)
);
