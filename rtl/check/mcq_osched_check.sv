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
    input wire [      `MCQ_EG_CREDIT_W-1:0] credit_reg,
    input wire                              read_fire,
    input wire                              choice_valid,
    input wire [          `MCQ_CLASS_W-1:0] choice_class,
    input wire [          `MCQ_CLASSES-1:0] next_valid_reg,
    input wire                              cur_valid_reg,
    input wire                              cur_complete_reg,
    input wire                              cur_close,
    input wire [          `MCQ_WORDS_W-1:0] cur_close_words,
    input wire [          `MCQ_WORDS_W-1:0] cur_index_reg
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
  localparam [`MCQ_EG_CREDIT_W-1:0] CREDIT_MAX = `MCQ_EG_FIFO_DEPTH;

  // One command per cycle
  a_cmd_onehot :
  assert property (@(posedge clk) disable iff (rst || !armed) $onehot0(m_cmd_sel));

  // Metadata goes with read commands and filler words only
  a_meta_read :
  assert property (@(posedge clk) disable iff (rst || !armed)
      m_meta_valid == (m_meta_filler || (m_cmd_sel != '0 && m_cmd_op == `MCQ_OP_READ)));

  a_filler_alone :
  assert property (@(posedge clk) disable iff (rst || !armed) m_meta_filler |-> m_cmd_sel == '0);

  // Egress credit stays in range
  a_credit_max :
  assert property (@(posedge clk) disable iff (rst || !armed) credit_reg <= CREDIT_MAX);

  a_credit_used :
  assert property (@(posedge clk) disable iff (rst || !armed) read_fire |-> credit_reg != '0);

  // The class pick names a filled next register
  a_choice_filled :
  assert property (@(posedge clk) disable iff (rst || !armed) choice_valid |-> next_valid_reg[choice_class]);

  // A packet that ends short ends after the words already read
  a_close_ahead :
  assert property (@(posedge clk) disable iff (rst || !armed)
      cur_valid_reg && !cur_complete_reg && cur_close |-> cur_close_words > cur_index_reg);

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

  c_credit_empty :
  cover property (@(posedge clk) disable iff (rst || !armed) credit_reg == '0);

endmodule

bind mcq_osched mcq_osched_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_osched_check (
    .clk             (clk),
    .rst             (rst),
    .m_cmd_sel       (m_cmd_sel),
    .m_cmd_op        (m_cmd_op),
    .m_meta_valid    (m_meta_valid),
    .m_meta_filler   (m_meta_filler),
    .window_push     (window_push),
    .pop             (pop),
    .credit_reg      (credit_reg),
    .read_fire       (read_fire),
    .choice_valid    (choice_valid),
    .choice_class    (choice_class),
    .next_valid_reg  (next_valid_reg),
    .cur_valid_reg   (cur_valid_reg),
    .cur_complete_reg(cur_complete_reg),
    .cur_close       (cur_close),
    .cur_close_words (cur_close_words),
    .cur_index_reg   (cur_index_reg)
);
