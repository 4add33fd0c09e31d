// Input gang set checker

`include "mcq_defs.vh"

// Bound into the column reader, so that it sits inside the column and reaches
// the column's crosspoints by upward names (g_row[r].u_xpoint). The simulator
// compiles a column as a block of its own, and a checker bound to the column
// itself would also land on the block's stub.
module mcq_gang_set_check #(
    parameter NUM_PORTS = 32
) (
    input wire clk,
    input wire rst,
    input wire cfg_gang
);

  localparam GANG_LANES = 4;
  localparam GROUPS = NUM_PORTS / GANG_LANES;
  localparam CLASSES = `MCQ_CLASSES;
  localparam USED_W = `MCQ_XP_USED_W;
  localparam UNITS_W = `MCQ_UNITS_W;
  localparam TAG_W = `MCQ_TAG_W;
  localparam BEATS_W = 2;
  localparam DESC_TAG_LSB = UNITS_W + 2;

  // Check builds of up to 8 ports only
  // The top-level tests of ganging run at 8 ports, and the 32-port build
  // would carry several thousand more assertions in every test.
  if (NUM_PORTS <= 8) begin : g_small

    // Arm the checks after the first reset
    wire armed;

    mcq_check_arm u_arm (
        .clk  (clk),
        .rst  (rst),
        .armed(armed)
    );

    genvar group;
    genvar lane;
    genvar class_index;

    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam LEADER = group * GANG_LANES;

      // The set of an input gang in a port column is its four rows
      wire ganged = !cfg_gang && g_row[LEADER].u_xpoint.cfg_row_gang;

      for (lane = 1; lane < GANG_LANES; lane = lane + 1) begin : g_lane
        localparam MEMBER = LEADER + lane;

        // Hold the member's tag offset from the switch
        // Tags count from reset and go on through port mode, so a member's
        // count can differ from its leader's by a constant while ganged. A
        // member's tags are never read.
        logic [TAG_W-1:0] offset_reg;
        logic             ganged_reg;
        wire  [TAG_W-1:0] offset;

        assign offset = ganged_reg ? offset_reg :
            g_row[MEMBER].u_xpoint.tag_reg - g_row[LEADER].u_xpoint.tag_reg;

        always_ff @(posedge clk) begin
          if (rst) begin
            ganged_reg <= 1'b0;
          end else begin
            ganged_reg <= ganged;
          end
          offset_reg <= offset;
        end

        // Same open packet and tags
        a_set_open :
        assert property (@(posedge clk) disable iff (rst || !armed)
            ganged |-> g_row[MEMBER].u_xpoint.open_valid_reg == g_row[LEADER].u_xpoint.open_valid_reg
            && g_row[MEMBER].u_xpoint.tag_reg - offset == g_row[LEADER].u_xpoint.tag_reg
            && (!g_row[LEADER].u_xpoint.open_valid_reg
                || (g_row[MEMBER].u_xpoint.open_class_reg == g_row[LEADER].u_xpoint.open_class_reg
                    && g_row[MEMBER].u_xpoint.open_tag_reg - offset == g_row[LEADER].u_xpoint.open_tag_reg
                    && g_row[MEMBER].u_xpoint.open_words_reg == g_row[LEADER].u_xpoint.open_words_reg
                    && g_row[MEMBER].u_xpoint.open_units_reg == g_row[LEADER].u_xpoint.open_units_reg
                    && g_row[MEMBER].u_xpoint.open_mark_reg == g_row[LEADER].u_xpoint.open_mark_reg)));

        // Same descriptor for every packet
        // A member never pushes, so it queues a descriptor at every packet
        // end. The leader queues one unless it pushed the packet open.
        a_set_descriptor :
        assert property (@(posedge clk) disable iff (rst || !armed)
            ganged |-> g_row[MEMBER].u_xpoint.desc_write == g_row[LEADER].u_xpoint.packet_end
            && (!g_row[LEADER].u_xpoint.packet_end
                || (g_row[MEMBER].u_xpoint.desc_enc_data[DESC_TAG_LSB-1:0]
                    == g_row[LEADER].u_xpoint.desc_enc_data[DESC_TAG_LSB-1:0]
                    && g_row[MEMBER].u_xpoint.desc_enc_data[DESC_TAG_LSB+:TAG_W] - offset
                    == g_row[LEADER].u_xpoint.desc_enc_data[DESC_TAG_LSB+:TAG_W])));

        // Departures of a set in the same cycle
        a_set_departure :
        assert property (@(posedge clk) disable iff (rst || !armed)
            ganged |-> g_row[MEMBER].u_xpoint.m_dep_valid == g_row[LEADER].u_xpoint.m_dep_valid
            && (!g_row[LEADER].u_xpoint.m_dep_valid
                || g_row[MEMBER].u_xpoint.m_dep_class == g_row[LEADER].u_xpoint.m_dep_class));

        for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
          // Same words used, counting the words read from the head slice
          a_set_used :
          assert property (@(posedge clk) disable iff (rst || !armed)
              ganged |-> g_row[MEMBER].u_xpoint.class_used[class_index*USED_W+:USED_W]
              + USED_W'(g_row[MEMBER].u_xpoint.head_reads_reg[class_index*BEATS_W+:BEATS_W])
              == g_row[LEADER].u_xpoint.class_used[class_index*USED_W+:USED_W]
              + USED_W'(g_row[LEADER].u_xpoint.head_reads_reg[class_index*BEATS_W+:BEATS_W]));

          // Members keep descriptor queues of equal length
          // They write the same entries in the same cycles and retire them
          // with the set's departures. Their pointers can differ, because each
          // returns to the base when its own crosspoint is idle.
          if (lane > 1) begin : g_queue
            a_member_queue :
            assert property (@(posedge clk) disable iff (rst || !armed)
                ganged |-> g_row[MEMBER].u_xpoint.g_class[class_index].u_class.unpushed_reg
                == g_row[LEADER+1].u_xpoint.g_class[class_index].u_class.unpushed_reg);
          end
        end
      end

      c_set_departs :
      cover property (@(posedge clk) disable iff (rst || !armed)
          ganged && g_row[LEADER].u_xpoint.m_dep_valid);
    end
  end

endmodule

bind mcq_colread mcq_gang_set_check #(
    .NUM_PORTS(NUM_PORTS)
) u_mcq_gang_set_check (
    .clk     (core_clk),
    .rst     (core_rst),
    .cfg_gang(cfg_gang)
);
