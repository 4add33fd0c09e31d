// Row drain and gang switch control

`include "mcq_defs.vh"

module mcq_contain #(
    parameter NUM_PORTS = 32
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire                                 s_drain_go,
    input  wire [       `MCQ_DRAIN_INDEX_W-1:0] s_drain_row,
    input  wire                                 s_drain_discard,
    input  wire                                 s_drain_resume,
    input  wire [                NUM_PORTS-1:0] s_ingress_idle,
    input  wire [                NUM_PORTS-1:0] s_dep_idle,
    input  wire [      NUM_PORTS*NUM_PORTS-1:0] s_column_empty,
    input  wire [NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_active,
    input  wire [NUM_PORTS/`MCQ_GANG_LANES-1:0] cfg_gang_block,
    input  wire [                NUM_PORTS-1:0] s_gang_ack,
    input  wire [                NUM_PORTS-1:0] s_egress_idle,
    // Link reset pin, synchronized to clk
    input  wire                                 s_link_rst,
    output wire [                NUM_PORTS-1:0] ctl_row_hold,
    output wire [                NUM_PORTS-1:0] ctl_row_discard,
    output wire [                NUM_PORTS-1:0] ctl_row_apply,
    output wire [                NUM_PORTS-1:0] evt_drain_done,
    output wire [NUM_PORTS/`MCQ_GANG_LANES-1:0] ctl_gang_switch,
    output wire                                 ctl_hol_tick
);

  localparam INDEX_W = `MCQ_DRAIN_INDEX_W;
  localparam COUNT_W = `MCQ_DRAIN_CONFIRM_W;
  localparam GROUP_SIZE = 8;
  localparam GROUPS = (NUM_PORTS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam PADDED = GROUPS * GROUP_SIZE;
  localparam integer CONFIRM_LAST_VALUE = `MCQ_DRAIN_CONFIRM - 1;
  localparam [COUNT_W-1:0] CONFIRM_LAST = CONFIRM_LAST_VALUE[COUNT_W-1:0];
  localparam LANES = `MCQ_GANG_LANES;
  localparam GANGS = NUM_PORTS / LANES;
  localparam GANG_COUNT_W = `MCQ_GANG_CONFIRM_W;
  localparam integer GANG_LAST_VALUE = `MCQ_GANG_CONFIRM - 1;
  localparam [GANG_COUNT_W-1:0] GANG_LAST = GANG_LAST_VALUE[GANG_COUNT_W-1:0];

  // Drain states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_DRAIN = 2'd1;
  localparam [STATE_W-1:0] STATE_CONFIRM = 2'd2;
  localparam [STATE_W-1:0] STATE_HELD = 2'd3;

  genvar row;
  genvar column;
  genvar group;
  genvar gang;

  // Per-row terms shared between rows of a gang
  wire [  NUM_PORTS-1:0] row_empty;
  wire [  NUM_PORTS-1:0] row_go;
  wire [  NUM_PORTS-1:0] drain_idle;
  wire [  NUM_PORTS-1:0] hold_next;
  wire [  NUM_PORTS-1:0] discard_next;
  wire [  NUM_PORTS-1:0] apply_next;
  wire [      GANGS-1:0] gang_hold_next;

  // Count the head-of-line ticks
  reg  [`MCQ_TICK_W-1:0] tick_count_reg;
  reg                    tick_reg;

  always @(posedge clk) begin
    if (rst) begin
      tick_count_reg <= {`MCQ_TICK_W{1'b0}};
      tick_reg       <= 1'b0;
    end else begin
      tick_count_reg <= tick_count_reg + 1'b1;
      tick_reg       <= tick_count_reg == {`MCQ_TICK_W{1'b1}};
    end
  end

  assign ctl_hol_tick = tick_reg;

  // Per-row drain controllers
  generate
    for (row = 0; row < NUM_PORTS; row = row + 1) begin : g_row
      localparam integer ROW_INDEX = row;
      localparam integer GANG = row / LANES;
      localparam integer LEADER = GANG * LANES;
      localparam IS_LEADER = row == LEADER;

      // Gather this row's bit from every column
      wire [PADDED-1:0] column_bits;

      for (column = 0; column < PADDED; column = column + 1) begin : g_column
        if (column < NUM_PORTS) begin : g_real
          assign column_bits[column] = s_column_empty[column*NUM_PORTS+row];
        end else begin : g_pad
          assign column_bits[column] = 1'b1;
        end
      end

      // Reduce the column flags in two register stages
      // The idle flags are delayed by one stage to line up with the groups.
      reg [GROUPS-1:0] group_empty_reg;
      reg              local_idle_reg;
      reg              row_empty_reg;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        always @(posedge clk) begin
          if (rst) begin
            group_empty_reg[group] <= 1'b0;
          end else begin
            group_empty_reg[group] <= &column_bits[group*GROUP_SIZE+:GROUP_SIZE];
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          local_idle_reg <= 1'b0;
          row_empty_reg  <= 1'b0;
        end else begin
          local_idle_reg <= s_ingress_idle[row] && s_dep_idle[row];
          row_empty_reg  <= &group_empty_reg && local_idle_reg;
        end
      end

      assign row_empty[row] = row_empty_reg;
      assign row_go[row] = s_drain_go && s_drain_row == ROW_INDEX[INDEX_W-1:0];

      // Decode the commands for this row
      // A member row of an active gang takes no command of its own, because
      // the leader's drain covers it. The leader then waits for all four rows.
      wire               member = cfg_gang_active[GANG] && !IS_LEADER;
      wire               gang_lead = cfg_gang_active[GANG] && IS_LEADER;
      wire               empty = gang_lead ? &row_empty[LEADER+:LANES] : row_empty_reg;
      wire               row_hit = row_go[row] && !member;
      wire               go_start = row_hit && !s_drain_resume;
      wire               go_resume = row_hit && s_drain_resume;

      reg  [STATE_W-1:0] state_reg;
      reg  [STATE_W-1:0] state_next;
      reg  [COUNT_W-1:0] count_reg;
      reg  [COUNT_W-1:0] count_next;
      reg                row_apply_next;
      reg                row_discard_next;
      reg                discard_reg;
      reg                apply_reg;
      reg                done_reg;
      reg                row_hold_reg;
      reg                row_discard_reg;
      reg                row_apply_reg;

      // Step the drain
      // A row seen empty is held and must stay empty for the whole confirm
      // window. Any word that was already past the port when the hold took
      // effect shows up in one of the sampled terms within that window, and
      // the drain then releases the hold and keeps waiting.
      always @* begin
        state_next = state_reg;
        count_next = count_reg;
        row_apply_next = 1'b0;
        row_discard_next = discard_reg;

        if (go_resume) begin
          row_discard_next = 1'b0;
        end else if (go_start) begin
          row_discard_next = s_drain_discard;
        end

        case (state_reg)
          STATE_DRAIN: begin
            if (go_resume) begin
              state_next = STATE_IDLE;
            end else if (empty) begin
              state_next = STATE_CONFIRM;
              count_next = {COUNT_W{1'b0}};
            end
          end
          STATE_CONFIRM: begin
            if (go_resume) begin
              state_next = STATE_IDLE;
            end else if (!empty) begin
              state_next = STATE_DRAIN;
            end else if (count_reg == CONFIRM_LAST) begin
              state_next = STATE_HELD;
              row_apply_next = 1'b1;
            end else begin
              count_next = count_reg + 1'b1;
            end
          end
          STATE_HELD: begin
            if (go_resume) begin
              state_next = STATE_IDLE;
            end else if (go_start) begin
              state_next = STATE_CONFIRM;
              count_next = {COUNT_W{1'b0}};
            end
          end
          default: begin
            if (go_start) begin
              state_next = STATE_DRAIN;
            end
          end
        endcase
      end

      // Register the state
      // A go or resume in the cycle of the apply request cancels that drain
      // end, here and in mcq_cfg alike, so no done event is sent for it.
      always @(posedge clk) begin
        if (rst) begin
          state_reg   <= STATE_IDLE;
          count_reg   <= {COUNT_W{1'b0}};
          discard_reg <= 1'b0;
          apply_reg   <= 1'b0;
          done_reg    <= 1'b0;
        end else begin
          state_reg   <= state_next;
          count_reg   <= count_next;
          discard_reg <= row_discard_next;
          apply_reg   <= row_apply_next;
          done_reg    <= apply_reg && !row_hit;
        end
      end

      assign drain_idle[row] = state_reg == STATE_IDLE;
      assign hold_next[row] = state_next == STATE_CONFIRM || state_next == STATE_HELD;
      assign discard_next[row] = row_discard_next &&
          (state_next == STATE_DRAIN || state_next == STATE_CONFIRM);
      assign apply_next[row] = row_apply_next;
      assign evt_drain_done[row] = done_reg;

      // Register the row outputs, member rows from the leader's drain
      // Each output bit fans out to every column, so it leaves a register
      // with no logic after it. The register takes the next-state terms to
      // keep the cycle. A row's member select changes only in the cycle
      // after a gang switch, and the switch needs every row of the group
      // idle with no command, so both selects give the same value then.
      always @(posedge clk) begin
        if (rst) begin
          row_hold_reg    <= 1'b0;
          row_discard_reg <= 1'b0;
          row_apply_reg   <= 1'b0;
        end else begin
          row_hold_reg    <= (member ? hold_next[LEADER] : hold_next[row]) || gang_hold_next[GANG];
          row_discard_reg <= member ? discard_next[LEADER] : discard_next[row];
          row_apply_reg   <= member ? apply_next[LEADER] : apply_next[row];
        end
      end

      assign ctl_row_hold[row] = row_hold_reg;
      assign ctl_row_discard[row] = row_discard_reg;
      assign ctl_row_apply[row] = row_apply_reg;
    end
  endgenerate

  // Reduce each column over its rows in two register stages
  // The stages match the row reduction, so both terms of a gang switch
  // describe the same cycle.
  wire [NUM_PORTS-1:0] column_empty;

  generate
    for (column = 0; column < NUM_PORTS; column = column + 1) begin : g_column_empty
      wire [PADDED-1:0] row_bits;
      reg  [GROUPS-1:0] group_empty_reg;
      reg               column_empty_reg;

      for (row = 0; row < PADDED; row = row + 1) begin : g_bit
        if (row < NUM_PORTS) begin : g_real
          assign row_bits[row] = s_column_empty[column*NUM_PORTS+row];
        end else begin : g_pad
          assign row_bits[row] = 1'b1;
        end
      end

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        always @(posedge clk) begin
          if (rst) begin
            group_empty_reg[group] <= 1'b0;
          end else begin
            group_empty_reg[group] <= &row_bits[group*GROUP_SIZE+:GROUP_SIZE];
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          column_empty_reg <= 1'b0;
        end else begin
          column_empty_reg <= &group_empty_reg;
        end
      end

      assign column_empty[column] = column_empty_reg;
    end
  endgenerate

  // Gather the acknowledges of every row and the idle egress of every column
  reg                 ack_all_reg;
  reg [NUM_PORTS-1:0] egress_idle_reg;

  always @(posedge clk) begin
    if (rst) begin
      ack_all_reg     <= 1'b0;
      egress_idle_reg <= {NUM_PORTS{1'b0}};
    end else begin
      ack_all_reg     <= &s_gang_ack;
      egress_idle_reg <= s_egress_idle;
    end
  end

  // Per-gang switch controllers
  generate
    for (gang = 0; gang < GANGS; gang = gang + 1) begin : g_gang
      localparam integer FIRST = gang * LANES;

      // Wait for a pending group to be blocked everywhere and empty
      // The group's rows are held while the window runs, as in a drain, so a
      // packet that started on one of them just before shows up in the row
      // terms within the window. A drain command to any row of the group
      // stops the window in the cycle it arrives, so no drain can start on
      // the edge of a switch. The core copy of the link reset pin stops the
      // window too, because the reset markers of a link reset must meet all
      // four lanes in the same mode. The copy rises before the first marker
      // can reach the core, and a marker still in flight when it falls
      // reaches the core well inside the window that follows.
      wire ready = cfg_gang_block[gang] && ack_all_reg && &row_empty[FIRST+:LANES] &&
          &column_empty[FIRST+:LANES] && &egress_idle_reg[FIRST+:LANES] &&
          &drain_idle[FIRST+:LANES] && !(|row_go[FIRST+:LANES]) && !s_link_rst;

      reg confirm_reg;
      reg [GANG_COUNT_W-1:0] count_reg;
      reg confirm_next;
      reg [GANG_COUNT_W-1:0] count_next;
      reg switch_now;

      // Step the window
      always @* begin
        confirm_next = confirm_reg;
        count_next   = count_reg;
        switch_now   = 1'b0;
        if (!ready) begin
          confirm_next = 1'b0;
        end else if (!confirm_reg) begin
          confirm_next = 1'b1;
          count_next   = {GANG_COUNT_W{1'b0}};
        end else if (count_reg == GANG_LAST) begin
          confirm_next = 1'b0;
          switch_now   = 1'b1;
        end else begin
          count_next = count_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          confirm_reg <= 1'b0;
          count_reg   <= {GANG_COUNT_W{1'b0}};
        end else begin
          confirm_reg <= confirm_next;
          count_reg   <= count_next;
        end
      end

      assign gang_hold_next[gang]  = confirm_next;
      assign ctl_gang_switch[gang] = switch_now;
    end
  endgenerate

endmodule
