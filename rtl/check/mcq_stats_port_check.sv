// Statistics port checker

`include "mcq_defs.vh"

module mcq_stats_port_check #(
    parameter COUNT_W = 6,
    parameter EVENTS  = 17,
    parameter SKIPPED = 12
) (
    input wire                                 clk,
    input wire                                 rst,
    input wire                                 s_in_valid,
    input wire [             `MCQ_CLASS_W-1:0] s_in_class,
    input wire [               `MCQ_LEN_W-1:0] s_in_bytes,
    input wire                                 s_out_valid,
    input wire [             `MCQ_CLASS_W-1:0] s_out_class,
    input wire [               `MCQ_LEN_W-1:0] s_out_bytes,
    input wire [ `MCQ_CLASSES*`MCQ_STAT_W-1:0] in_pkts_reg,
    input wire [`MCQ_CLASSES*`MCQ_BYTES_W-1:0] in_bytes_reg,
    input wire [ `MCQ_CLASSES*`MCQ_STAT_W-1:0] out_pkts_reg,
    input wire [`MCQ_CLASSES*`MCQ_BYTES_W-1:0] out_bytes_reg,
    // The MAX_RES slot keeps no count and is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [           EVENTS*COUNT_W-1:0] increment,
    input wire [       EVENTS*`MCQ_STAT_W-1:0] event_reg
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam STAT_W = `MCQ_STAT_W;
  localparam BYTES_W = `MCQ_BYTES_W;

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  // Predict the class counters one cycle ahead
  logic                    in_check_reg;
  logic [`MCQ_CLASS_W-1:0] in_class_reg;
  logic [      STAT_W-1:0] in_pkts_expect_reg;
  logic [     BYTES_W-1:0] in_bytes_expect_reg;
  logic                    out_check_reg;
  logic [`MCQ_CLASS_W-1:0] out_class_reg;
  logic [      STAT_W-1:0] out_pkts_expect_reg;
  logic [     BYTES_W-1:0] out_bytes_expect_reg;

  always_ff @(posedge clk) begin
    in_check_reg         <= !rst && s_in_valid;
    in_class_reg         <= s_in_class;
    in_pkts_expect_reg   <= in_pkts_reg[s_in_class*STAT_W+:STAT_W] + 1'b1;
    in_bytes_expect_reg  <= in_bytes_reg[s_in_class*BYTES_W+:BYTES_W] + BYTES_W'(s_in_bytes);
    out_check_reg        <= !rst && s_out_valid;
    out_class_reg        <= s_out_class;
    out_pkts_expect_reg  <= out_pkts_reg[s_out_class*STAT_W+:STAT_W] + 1'b1;
    out_bytes_expect_reg <= out_bytes_reg[s_out_class*BYTES_W+:BYTES_W] + BYTES_W'(s_out_bytes);
  end

  // Every ingress and egress packet applied
  a_in_applied :
  assert property (@(posedge clk) disable iff (rst || !armed)
      in_check_reg |-> in_pkts_reg[in_class_reg*STAT_W+:STAT_W] == in_pkts_expect_reg &&
      in_bytes_reg[in_class_reg*BYTES_W+:BYTES_W] == in_bytes_expect_reg);

  a_out_applied :
  assert property (@(posedge clk) disable iff (rst || !armed)
      out_check_reg |-> out_pkts_reg[out_class_reg*STAT_W+:STAT_W] == out_pkts_expect_reg &&
      out_bytes_reg[out_class_reg*BYTES_W+:BYTES_W] == out_bytes_expect_reg);

  // Every increment of an event counter applied
  genvar index;

  generate
    for (index = 0; index < EVENTS; index = index + 1) begin : g_event
      if (index != SKIPPED) begin : g_count
        logic              check_reg;
        logic [STAT_W-1:0] expect_reg;

        always_ff @(posedge clk) begin
          check_reg <= !rst && increment[index*COUNT_W+:COUNT_W] != '0;
          expect_reg <= event_reg[index*STAT_W+:STAT_W] +
              STAT_W'(increment[index*COUNT_W+:COUNT_W]);
        end

        a_event_applied :
        assert property (@(posedge clk) disable iff (rst || !armed)
            check_reg |-> event_reg[index*STAT_W+:STAT_W] == expect_reg);
      end
    end
  endgenerate

endmodule

bind mcq_stats_port mcq_stats_port_check #(
    .COUNT_W(COUNT_W),
    .EVENTS (EVENTS),
    .SKIPPED(EVT_MAX_RES)
) u_mcq_stats_port_check (
    .clk          (clk),
    .rst          (rst),
    .s_in_valid   (s_in_valid),
    .s_in_class   (s_in_class),
    .s_in_bytes   (s_in_bytes),
    .s_out_valid  (s_out_valid),
    .s_out_class  (s_out_class),
    .s_out_bytes  (s_out_bytes),
    .in_pkts_reg  (in_pkts_reg),
    .in_bytes_reg (in_bytes_reg),
    .out_pkts_reg (out_pkts_reg),
    .out_bytes_reg(out_bytes_reg),
    .increment    (increment),
    .event_reg    (event_reg)
);
