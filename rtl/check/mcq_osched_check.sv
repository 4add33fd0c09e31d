// Output scheduler checker

`include "mcq_defs.vh"

module mcq_osched_check #(
    parameter NUM_PORTS = 32
) (
    input wire                              clk,
    input wire                              rst,
    input wire [             NUM_PORTS-1:0] m_cmd_sel,
    input wire                              m_cmd_op,
    input wire                              m_meta_valid,
    input wire                              m_meta_filler,
    input wire [`MCQ_CLASSES*NUM_PORTS-1:0] window_push,
    input wire [`MCQ_CLASSES*NUM_PORTS-1:0] pop,
    input wire [`MCQ_CLASSES*NUM_PORTS-1:0] stage_pop,
    input wire [`MCQ_CLASSES*NUM_PORTS-1:0] side_pop,
    input wire                              choice_valid,
    input wire [          `MCQ_CLASS_W-1:0] choice_class,
    input wire [          `MCQ_CLASSES-1:0] next_valid_reg,
    input wire [          `MCQ_CLASSES-1:0] next_ready,
    input wire [          `MCQ_CLASSES-1:0] backlog,
    input wire                              m_evt_discard,
    input wire [           `MCQ_DISC_W-1:0] m_evt_discard_reason
);

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );


  localparam WINDOWS = `MCQ_CLASSES * NUM_PORTS;
  localparam OCC_W = `MCQ_WIN_ADDR_W + 1;
  localparam [OCC_W-1:0] WIN_DEPTH = `MCQ_WIN_DEPTH;

  // One command per cycle
  a_cmd_onehot :
  assert property (@(posedge clk) disable iff (rst || !armed) $onehot0(m_cmd_sel));

  // Metadata goes with read commands and filler words only
  a_meta_read :
  assert property (@(posedge clk) disable iff (rst || !armed)
      m_meta_valid == (m_meta_filler || (m_cmd_sel != '0 && m_cmd_op == `MCQ_OP_READ)));

  a_filler_alone :
  assert property (@(posedge clk) disable iff (rst || !armed) m_meta_filler |-> m_cmd_sel == '0);

  // The class pick names a filled next register
  a_choice_filled :
  assert property (@(posedge clk) disable iff (rst || !armed) choice_valid |-> next_valid_reg[choice_class]);

  // A ready class is backlogged, which the class pick relies on
  a_ready_backlog :
  assert property (@(posedge clk) disable iff (rst || !armed) (next_ready & ~backlog) == '0);

  // Stage one and the side discards never take the same head
  a_pop_once :
  assert property (@(posedge clk) disable iff (rst || !armed) (stage_pop & side_pop) == '0);

  // Count window occupancy independently
  genvar window;

  generate
    for (window = 0; window < WINDOWS; window = window + 1) begin : g_window
      reg [OCC_W-1:0] occupancy_reg;

      always @(posedge clk) begin
        if (rst) begin
          occupancy_reg <= '0;
        end else begin
          occupancy_reg <= occupancy_reg + window_push[window] - pop[window];
        end
      end

      a_window_overflow :
      assert property (@(posedge clk) disable iff (rst || !armed)
          window_push[window] && !pop[window] |-> occupancy_reg < WIN_DEPTH);

      a_window_underflow :
      assert property (@(posedge clk) disable iff (rst || !armed) pop[window] |-> occupancy_reg != '0);
    end
  endgenerate

  c_timeout_discard :
  cover property (@(posedge clk) disable iff (rst || !armed)
      m_evt_discard && m_evt_discard_reason == `MCQ_DISC_TIMEOUT);

endmodule

bind mcq_osched mcq_osched_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_osched_check (
    .clk                 (clk),
    .rst                 (rst),
    .m_cmd_sel           (m_cmd_sel),
    .m_cmd_op            (m_cmd_op),
    .m_meta_valid        (m_meta_valid),
    .m_meta_filler       (m_meta_filler),
    .window_push         (window_push),
    .pop                 (pop),
    .stage_pop           (stage_pop),
    .side_pop            (side_pop),
    .choice_valid        (choice_valid),
    .choice_class        (choice_class),
    .next_valid_reg      (next_valid_reg),
    .next_ready          (next_ready),
    .backlog             (backlog),
    .m_evt_discard       (m_evt_discard),
    .m_evt_discard_reason(m_evt_discard_reason)
);
