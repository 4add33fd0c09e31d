// Output gang set and egress checker

`include "mcq_defs.vh"

module mcq_gang_egress_check #(
    parameter NUM_PORTS = 32
) (
    input wire                                        core_clk,
    input wire                                        core_rst,
    input wire                                        link_clk,
    input wire                                        link_rst,
    input wire                                        link_core_rst,
    input wire [                     NUM_PORTS/4-1:0] cfg_gang_active,
    input wire [             NUM_PORTS*NUM_PORTS-1:0] column_dep_valid,
    input wire [NUM_PORTS*NUM_PORTS*`MCQ_CLASS_W-1:0] column_dep_class,
    input wire [             NUM_PORTS*NUM_PORTS-1:0] column_empty,
    input wire [                       NUM_PORTS-1:0] gang_meta_valid,
    input wire [                       NUM_PORTS-1:0] gang_cmd_last,
    input wire [                       NUM_PORTS-1:0] gang_meta_drop,
    input wire [                       NUM_PORTS-1:0] column_tvalid,
    input wire [                       NUM_PORTS-1:0] column_tready,
    input wire [                       NUM_PORTS-1:0] m_axis_tlast
);

  localparam GANG_LANES = 4;
  localparam GROUPS = NUM_PORTS / GANG_LANES;
  localparam CLASS_W = `MCQ_CLASS_W;

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (core_clk),
      .rst  (core_rst),
      .armed(armed)
  );

  genvar group;
  genvar row;
  genvar lane;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_output
      localparam LEADER = group * GANG_LANES;

      // Departures of a set in the same cycle
      // A row of an input gang writes lane j of an output gang from its own
      // lane j, so that set is the diagonal. A port row's set is its four
      // crosspoints in the gang's columns.
      for (row = 0; row < NUM_PORTS; row = row + 1) begin : g_row_set
        localparam ROW_GROUP = row / GANG_LANES;
        localparam ROW_LANE = row % GANG_LANES;

        begin : g_set
          wire                 input_gang = cfg_gang_active[ROW_GROUP];
          wire [          3:0] dep_valid;
          wire [4*CLASS_W-1:0] dep_class;
          wire [          3:0] empty;

          for (lane = 0; lane < GANG_LANES; lane = lane + 1) begin : g_set_lane
            localparam COLUMN = LEADER + lane;
            localparam DIAGONAL = ROW_GROUP * GANG_LANES + lane;

            // Pick the set's crosspoint in this lane's column
            wire [31:0] set_row = input_gang ? DIAGONAL : row;

            assign dep_valid[lane] = column_dep_valid[COLUMN*NUM_PORTS+set_row];
            assign dep_class[lane*CLASS_W+:CLASS_W] =
                column_dep_class[(COLUMN*NUM_PORTS+set_row)*CLASS_W+:CLASS_W];
            assign empty[lane] = column_empty[COLUMN*NUM_PORTS+set_row];
          end

          // Take each input gang's set once, at its leader row
          wire checked = armed && cfg_gang_active[group] && (!input_gang || ROW_LANE == 0);

          a_set_departure :
          assert property (@(posedge core_clk) disable iff (core_rst || !checked)
              (dep_valid == 4'b0000 || dep_valid == 4'b1111)
              && (dep_valid == 4'b0000 || dep_class == {4{dep_class[0+:CLASS_W]}}));

          // Sets between two gangs are written and read in lock step
          a_set_empty :
          assert property (@(posedge core_clk) disable iff (core_rst || !checked || !input_gang)
              empty == 4'b0000 || empty == 4'b1111);
        end
      end

      // Follow each lane's words from the leader's read beats
      // Every beat that the leader's scheduler does not drop puts one word
      // into each lane's egress, and the lane sends them in order, with tlast
      // on the beats that end a packet. The ledger holds only from a reset
      // of the whole block, because a reset of one domain ends packets with
      // filler words of its own.
      logic       whole_reset_reg;
      logic [2:0] resets_reg;
      wire  [2:0] resets = {core_rst, link_rst, link_core_rst};

      // Note a reset of all three domains, and forget it when one starts alone
      // The resets of one full reset rise and fall at different cycles, so
      // only a rise outside a full reset ends the ledger.
      always_ff @(posedge core_clk) begin
        resets_reg <= resets;
        if (&resets) begin
          whole_reset_reg <= 1'b1;
        end else if (|(resets & ~resets_reg)) begin
          whole_reset_reg <= 1'b0;
        end
      end

      for (lane = 0; lane < GANG_LANES; lane = lane + 1) begin : g_lane
        localparam PORT = LEADER + lane;

        logic beats_q[$];
        logic expected_last;
        logic expected_any;
        wire move = column_tvalid[PORT] && column_tready[PORT];
        wire follow = whole_reset_reg && cfg_gang_active[group];

        // Push in the core domain and pop in the link domain
        always @(posedge core_clk) begin
          if (!follow || core_rst) begin
            beats_q.delete();
          end else if (gang_meta_valid[LEADER] && !gang_meta_drop[LEADER]) begin
            beats_q.push_back(gang_cmd_last[LEADER]);
          end
        end

        always @(posedge link_clk) begin
          if (follow && move && beats_q.size() != 0) begin
            void'(beats_q.pop_front());
          end
        end

        always_comb begin
          expected_any  = beats_q.size() != 0;
          expected_last = expected_any ? beats_q[0] : 1'b0;
        end

        a_lane_word_once :
        assert property (@(posedge link_clk) disable iff (link_rst || !armed || !follow)
            move |-> expected_any);

        a_lane_order :
        assert property (@(posedge link_clk) disable iff (link_rst || !armed || !follow)
            move && expected_any |-> m_axis_tlast[PORT] == expected_last);

        c_lane_packet :
        cover property (@(posedge link_clk) disable iff (link_rst || !armed || !follow)
            move && m_axis_tlast[PORT]);
      end
    end
  endgenerate

endmodule

bind mcq_top mcq_gang_egress_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_gang_egress_check (
    .core_clk        (core_clk),
    .core_rst        (core_rst),
    .link_clk        (link_clk),
    .link_rst        (link_rst),
    .link_core_rst   (link_core_rst),
    .cfg_gang_active (gang_active),
    .column_dep_valid(column_dep_valid),
    .column_dep_class(column_dep_class),
    .column_empty    (column_empty),
    .gang_meta_valid (gang_meta_valid),
    .gang_cmd_last   (gang_cmd_last),
    .gang_meta_drop  (gang_meta_drop),
    .column_tvalid   (column_tvalid),
    .column_tready   (column_tready),
    .m_axis_tlast    (m_axis_tlast)
);
