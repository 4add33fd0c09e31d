// Row drain checker

`include "mcq_defs.vh"

module mcq_contain_check #(
    parameter NUM_PORTS = 32
) (
    input wire                           clk,
    input wire                           rst,
    input wire [          NUM_PORTS-1:0] s_ingress_idle,
    input wire [          NUM_PORTS-1:0] s_dep_idle,
    input wire [NUM_PORTS*NUM_PORTS-1:0] s_column_empty,
    input wire [          NUM_PORTS-1:0] ctl_row_hold,
    input wire [          NUM_PORTS-1:0] ctl_row_discard,
    input wire [          NUM_PORTS-1:0] ctl_row_apply,
    input wire [          NUM_PORTS-1:0] m_drain_status,
    input wire [          NUM_PORTS-1:0] evt_drain_done,
    input wire                           ctl_hol_tick
);

  // Shortest empty run before an apply
  // The two reduction stages and the confirm window come before the apply, so
  // every term must have been empty for at least the window.
  localparam integer RUN_W = 8;
  localparam [RUN_W-1:0] EMPTY_RUN = `MCQ_DRAIN_CONFIRM;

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

  genvar row;
  genvar column;

  generate
    for (row = 0; row < NUM_PORTS; row = row + 1) begin : g_row
      logic [NUM_PORTS-1:0] column_bits;

      for (column = 0; column < NUM_PORTS; column = column + 1) begin : g_column
        assign column_bits[column] = s_column_empty[column*NUM_PORTS+row];
      end

      // Count the cycles every term has been empty
      wire all_empty = s_ingress_idle[row] && s_dep_idle[row] && &column_bits;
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

      // Status only on an empty held row
      a_status_empty :
      assert property (@(posedge clk) disable iff (rst || !armed)
          m_drain_status[row] |-> all_empty && ctl_row_hold[row] && !ctl_row_discard[row]);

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
      ) && !$past(
          m_drain_status[row]
      ));
    end
  endgenerate

endmodule

bind mcq_contain mcq_contain_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_contain_check (
    .clk            (clk),
    .rst            (rst),
    .s_ingress_idle (s_ingress_idle),
    .s_dep_idle     (s_dep_idle),
    .s_column_empty (s_column_empty),
    .ctl_row_hold   (ctl_row_hold),
    .ctl_row_discard(ctl_row_discard),
    .ctl_row_apply  (ctl_row_apply),
    .m_drain_status (m_drain_status),
    .evt_drain_done (evt_drain_done),
    .ctl_hol_tick   (ctl_hol_tick)
);
