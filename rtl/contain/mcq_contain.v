// Row drain control

`include "mcq_defs.vh"

module mcq_contain #(
    parameter NUM_PORTS = 32
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           s_drain_go,
    input  wire [ `MCQ_DRAIN_INDEX_W-1:0] s_drain_row,
    input  wire                           s_drain_discard,
    input  wire                           s_drain_resume,
    input  wire [          NUM_PORTS-1:0] s_ingress_idle,
    input  wire [          NUM_PORTS-1:0] s_dep_idle,
    input  wire [NUM_PORTS*NUM_PORTS-1:0] s_column_empty,
    output wire [          NUM_PORTS-1:0] ctl_row_hold,
    output wire [          NUM_PORTS-1:0] ctl_row_discard,
    output wire [          NUM_PORTS-1:0] ctl_row_apply,
    output wire [          NUM_PORTS-1:0] m_drain_status,
    output wire [          NUM_PORTS-1:0] evt_drain_done,
    output wire                           ctl_hol_tick
);

  localparam INDEX_W = `MCQ_DRAIN_INDEX_W;
  localparam COUNT_W = `MCQ_DRAIN_CONFIRM_W;
  localparam GROUP_SIZE = 8;
  localparam GROUPS = (NUM_PORTS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam PADDED = GROUPS * GROUP_SIZE;
  localparam integer CONFIRM_LAST_VALUE = `MCQ_DRAIN_CONFIRM - 1;
  localparam [COUNT_W-1:0] CONFIRM_LAST = CONFIRM_LAST_VALUE[COUNT_W-1:0];

  // Drain states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_DRAIN = 2'd1;
  localparam [STATE_W-1:0] STATE_CONFIRM = 2'd2;
  localparam [STATE_W-1:0] STATE_HELD = 2'd3;

  genvar row;
  genvar column;
  genvar group;

  // Count the head-of-line ticks
  reg [`MCQ_TICK_W-1:0] tick_count_reg;
  reg                   tick_reg;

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

      // Decode the commands for this row
      wire               row_hit = s_drain_go && s_drain_row == ROW_INDEX[INDEX_W-1:0];
      wire               go_start = row_hit && !s_drain_resume;
      wire               go_resume = row_hit && s_drain_resume;

      reg  [STATE_W-1:0] state_reg;
      reg  [STATE_W-1:0] state_next;
      reg  [COUNT_W-1:0] count_reg;
      reg  [COUNT_W-1:0] count_next;
      reg                apply_next;
      reg                discard_reg;
      reg                apply_reg;
      reg                hold_reg;
      reg                status_reg;
      reg                done_reg;

      // Step the drain
      // A row seen empty is held and must stay empty for the whole confirm
      // window. Any word that was already past the port when the hold took
      // effect shows up in one of the sampled terms within that window, and
      // the drain then releases the hold and keeps waiting.
      always @* begin
        state_next = state_reg;
        count_next = count_reg;
        apply_next = 1'b0;

        case (state_reg)
          STATE_DRAIN: begin
            if (go_resume) begin
              state_next = STATE_IDLE;
            end else if (row_empty_reg) begin
              state_next = STATE_CONFIRM;
              count_next = {COUNT_W{1'b0}};
            end
          end
          STATE_CONFIRM: begin
            if (go_resume) begin
              state_next = STATE_IDLE;
            end else if (!row_empty_reg) begin
              state_next = STATE_DRAIN;
            end else if (count_reg == CONFIRM_LAST) begin
              state_next = STATE_HELD;
              apply_next = 1'b1;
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

      // Register the state and the row outputs
      // The status bit rises one cycle after the apply request, in the cycle
      // in which the configuration shows the applied settings.
      always @(posedge clk) begin
        if (rst) begin
          state_reg   <= STATE_IDLE;
          count_reg   <= {COUNT_W{1'b0}};
          discard_reg <= 1'b0;
          apply_reg   <= 1'b0;
          hold_reg    <= 1'b0;
          status_reg  <= 1'b0;
          done_reg    <= 1'b0;
        end else begin
          state_reg  <= state_next;
          count_reg  <= count_next;
          apply_reg  <= apply_next;
          hold_reg   <= state_next == STATE_CONFIRM || state_next == STATE_HELD;
          status_reg <= (status_reg || apply_reg) && state_next == STATE_HELD;
          done_reg   <= apply_reg;
          if (go_resume) begin
            discard_reg <= 1'b0;
          end else if (go_start) begin
            discard_reg <= s_drain_discard;
          end
        end
      end

      assign ctl_row_hold[row] = hold_reg;
      assign ctl_row_discard[row] = discard_reg && (state_reg == STATE_DRAIN || state_reg == STATE_CONFIRM);
      assign ctl_row_apply[row] = apply_reg;
      assign m_drain_status[row] = status_reg;
      assign evt_drain_done[row] = done_reg;
    end
  endgenerate

endmodule
