// Ingress gang lane checker

`include "mcq_defs.vh"

module mcq_ingress_gang_check #(
    parameter NUM_PORTS = 32
) (
    input wire                              core_clk,
    input wire                              core_rst,
    input wire [           NUM_PORTS/4-1:0] cfg_gang_active,
    input wire [             NUM_PORTS-1:0] row_valid,
    input wire [             NUM_PORTS-1:0] row_first,
    input wire [             NUM_PORTS-1:0] row_last,
    input wire [             NUM_PORTS-1:0] row_beat_first,
    input wire [             NUM_PORTS-1:0] row_beat_last,
    input wire [NUM_PORTS*`MCQ_WORDS_W-1:0] row_beats,
    input wire [NUM_PORTS*`MCQ_WORDS_W-1:0] row_words,
    input wire [NUM_PORTS*`MCQ_UNITS_W-1:0] row_units,
    input wire [NUM_PORTS*`MCQ_CLASS_W-1:0] row_class,
    input wire [             NUM_PORTS-1:0] row_mark,
    input wire [             NUM_PORTS-1:0] row_error,
    input wire [ NUM_PORTS*`MCQ_TIME_W-1:0] row_stamp,
    input wire [             NUM_PORTS-1:0] row_stamped
);

  localparam GANG_LANES = 4;
  localparam GROUPS = NUM_PORTS / GANG_LANES;

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (core_clk),
      .rst  (core_rst),
      .armed(armed)
  );

  genvar group;
  genvar lane;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam LEADER = group * GANG_LANES;

      // Count the leader's beats of the open packet
      logic [`MCQ_WORDS_W-1:0] beat_reg;

      always_ff @(posedge core_clk) begin
        if (core_rst) begin
          beat_reg <= '0;
        end else if (row_valid[LEADER]) begin
          beat_reg <= row_last[LEADER] ? '0 : beat_reg + 1'b1;
        end
      end

      // Every lane writes its beat in the same cycle
      a_lanes_in_step :
      assert property (@(posedge core_clk) disable iff (core_rst || !armed)
          cfg_gang_active[group] |-> row_valid[LEADER+:GANG_LANES] == '0
          || row_valid[LEADER+:GANG_LANES] == '1);

      // The leader's last beat is the last one of its packet
      a_leader_slice :
      assert property (@(posedge core_clk) disable iff (core_rst || !armed)
          cfg_gang_active[group] && row_valid[LEADER] |-> row_last[LEADER]
          == (beat_reg + 1'b1 == row_beats[LEADER*`MCQ_WORDS_W+:`MCQ_WORDS_W]));

      for (lane = 1; lane < GANG_LANES; lane = lane + 1) begin : g_lane
        localparam MEMBER = LEADER + lane;

        // Members frame their slices as the leader does
        a_lane_frame :
        assert property (@(posedge core_clk) disable iff (core_rst || !armed)
            cfg_gang_active[group] && row_valid[LEADER] |-> row_first[MEMBER] == row_first[LEADER]
            && row_last[MEMBER] == row_last[LEADER]
            && row_beat_first[MEMBER] == row_beat_first[LEADER]
            && row_beat_last[MEMBER] == row_beat_last[LEADER]);

        // Members carry the leader's header result
        a_lane_fields :
        assert property (@(posedge core_clk) disable iff (core_rst || !armed)
            cfg_gang_active[group] && row_valid[LEADER] |->
            row_beats[MEMBER*`MCQ_WORDS_W+:`MCQ_WORDS_W] == row_beats[LEADER*`MCQ_WORDS_W+:`MCQ_WORDS_W]
            && row_words[MEMBER*`MCQ_WORDS_W+:`MCQ_WORDS_W] == row_words[LEADER*`MCQ_WORDS_W+:`MCQ_WORDS_W]
            && row_units[MEMBER*`MCQ_UNITS_W+:`MCQ_UNITS_W] == row_units[LEADER*`MCQ_UNITS_W+:`MCQ_UNITS_W]
            && row_class[MEMBER*`MCQ_CLASS_W+:`MCQ_CLASS_W] == row_class[LEADER*`MCQ_CLASS_W+:`MCQ_CLASS_W]
            && row_mark[MEMBER] == row_mark[LEADER]);

        // Every slice of a packet carries the leader's stamp and decision
        a_lane_stamp :
        assert property (@(posedge core_clk) disable iff (core_rst || !armed)
            cfg_gang_active[group] && row_valid[LEADER] |->
            row_stamped[MEMBER] == row_stamped[LEADER] && (!row_first[LEADER] ||
            row_stamp[MEMBER*`MCQ_TIME_W+:`MCQ_TIME_W] == row_stamp[LEADER*`MCQ_TIME_W+:`MCQ_TIME_W]));

        // The last word of every slice carries one error flag
        a_lane_error :
        assert property (@(posedge core_clk) disable iff (core_rst || !armed)
            cfg_gang_active[group] && row_valid[LEADER] && row_last[LEADER] |->
            row_error[MEMBER] == row_error[LEADER]);
      end

      c_gang_one_beat :
      cover property (@(posedge core_clk) disable iff (core_rst || !armed)
          cfg_gang_active[group] && row_valid[LEADER] && row_first[LEADER] && row_last[LEADER]);

      c_gang_three_beats :
      cover property (@(posedge core_clk) disable iff (core_rst || !armed)
          cfg_gang_active[group] && row_valid[LEADER] && row_last[LEADER] && beat_reg == 2);

      c_gang_errored :
      cover property (@(posedge core_clk) disable iff (core_rst || !armed)
          cfg_gang_active[group] && row_valid[LEADER] && row_last[LEADER] && row_error[LEADER]);
    end
  endgenerate

endmodule

bind mcq_top mcq_ingress_gang_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_ingress_gang_check (
    .core_clk       (core_clk),
    .core_rst       (core_rst),
    .cfg_gang_active(gang_active),
    .row_valid      (row_valid),
    .row_first      (row_first),
    .row_last       (row_last),
    .row_beat_first (row_beat_first),
    .row_beat_last  (row_beat_last),
    .row_beats      (row_beats),
    .row_words      (row_words),
    .row_units      (row_units),
    .row_class      (row_class),
    .row_mark       (row_mark),
    .row_error      (row_error),
    .row_stamp      (row_stamp),
    .row_stamped    (row_stamped)
);
