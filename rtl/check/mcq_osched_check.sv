// Output scheduler checker

`include "mcq_defs.vh"

module mcq_osched_check #(
    parameter NUM_PORTS = 32
) (
    input wire                                 clk,
    input wire                                 rst,
    input wire [                NUM_PORTS-1:0] m_cmd_sel,
    input wire [                NUM_PORTS-1:0] cmd_lead_sel,
    input wire [                NUM_PORTS-1:0] m_cmd_free_sel,
    input wire [                          3:0] m_cmd_lane_pad,
    input wire                                 m_cmd_row_gang,
    input wire                                 m_cmd_op,
    input wire                                 m_meta_valid,
    input wire                                 m_meta_filler,
    input wire                                 m_meta_drop,
    input wire [        $clog2(NUM_PORTS)-1:0] m_meta_row,
    input wire [   `MCQ_CLASSES*NUM_PORTS-1:0] window_push,
    input wire [   `MCQ_CLASSES*NUM_PORTS-1:0] pop,
    input wire [   `MCQ_CLASSES*NUM_PORTS-1:0] stage_pop,
    input wire [   `MCQ_CLASSES*NUM_PORTS-1:0] side_pop,
    input wire                                 choice_valid,
    input wire [             `MCQ_CLASS_W-1:0] choice_class,
    input wire [             `MCQ_CLASSES-1:0] next_valid_reg,
    input wire [             `MCQ_CLASSES-1:0] next_ready,
    input wire [             `MCQ_CLASSES-1:0] backlog,
    input wire                                 m_evt_discard,
    input wire [              `MCQ_DISC_W-1:0] m_evt_discard_reason,
    input wire [                NUM_PORTS-1:0] s_push_valid,
    input wire [   NUM_PORTS*`MCQ_CLASS_W-1:0] s_push_class,
    input wire [     NUM_PORTS*`MCQ_TAG_W-1:0] s_push_tag,
    input wire [   NUM_PORTS*`MCQ_WORDS_W-1:0] s_push_words,
    input wire [   NUM_PORTS*`MCQ_UNITS_W-1:0] s_push_units,
    input wire [                NUM_PORTS-1:0] s_push_mark,
    input wire [                NUM_PORTS-1:0] s_push_complete,
    input wire [                NUM_PORTS-1:0] s_prog_open_valid,
    input wire [     NUM_PORTS*`MCQ_TAG_W-1:0] s_prog_open_tag,
    input wire [     NUM_PORTS*`MCQ_TAG_W-1:0] s_prog_done_tag,
    input wire [   NUM_PORTS*`MCQ_WORDS_W-1:0] s_prog_done_words,
    input wire [   NUM_PORTS*`MCQ_CLASSES-1:0] s_tmo_valid,
    input wire                                 cfg_out_enable,
    input wire [                NUM_PORTS-1:0] ctl_row_discard,
    input wire [                NUM_PORTS-1:0] cfg_row_gang,
    input wire                                 cfg_col_gang,
    input wire [                          1:0] cfg_col_lane,
    input wire [                          1:0] s_eg_credit_return,
    input wire [                          5:0] s_gang_credit_return,
    input wire [             `MCQ_CLASS_W-1:0] m_cmd_class,
    input wire                                 m_cmd_first,
    input wire                                 m_cmd_last,
    input wire [             `MCQ_WORDS_W-1:0] m_cmd_words,
    input wire [         `MCQ_EG_CREDIT_W-1:0] credit_reg,
    input wire [       3*`MCQ_EG_CREDIT_W-1:0] lane_credit_reg,
    input wire [   `MCQ_CLASSES*NUM_PORTS-1:0] next_sel_reg,
    input wire [`MCQ_CLASSES*`MCQ_WORDS_W-1:0] next_words_reg,
    input wire [             `MCQ_CLASSES-1:0] next_mark_reg,
    input wire [             `MCQ_CLASSES-1:0] next_complete_reg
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


  // Pushed packets per row and class, in push order
  // Each first command must name the oldest packet of its row and class, and
  // the packet stays at the front until its read sequence or discard ends.
  localparam N = NUM_PORTS;
  localparam CLASSES = `MCQ_CLASSES;
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam TAG_W = `MCQ_TAG_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam ADDR_W = `MCQ_WIN_ADDR_W;
  localparam QUEUES = N * CLASSES;
  localparam UNITS_W = `MCQ_UNITS_W;
  localparam ROW_W = $clog2(N);
  localparam GANG_ROWS = 4 * (N / 4);

  // Wait bound of a head at this boundary, in core cycles
  // The bound of a complete head counts from its last word written, and the
  // crosspoint takes 3 of its 8 pipeline cycles before the scheduler sees
  // the head complete.
  localparam WORD_CYCLES = (`MCQ_MAX_WORDS * 5 + 3) / 4 + 2;
  localparam WAIT_BOUND = 8 - 3 + (N + 1) * WORD_CYCLES + (`MCQ_EG_FIFO_DEPTH * 5 + 3) / 4;
  localparam WAIT_W = 12;

  // Gang settings as the scheduler applies them, one cycle after its inputs
  logic [N-1:0] row_gang_reg;
  logic         col_gang_reg;
  logic [  1:0] col_lane_reg;
  logic         gang_leader;
  logic         gang_member;

  always_ff @(posedge clk) begin
    if (rst) begin
      row_gang_reg <= '0;
      col_gang_reg <= 1'b0;
      col_lane_reg <= '0;
    end else begin
      for (int index = 0; index < N; index++) begin
        row_gang_reg[index] <= cfg_row_gang[index] && index < GANG_ROWS;
      end
      col_gang_reg <= cfg_col_gang && GANG_ROWS != 0;
      col_lane_reg <= cfg_col_lane;
    end
  end

  assign gang_leader = col_gang_reg && col_lane_reg == 2'd0;
  assign gang_member = col_gang_reg && col_lane_reg != 2'd0;

  logic               drain_seen_reg;
  logic [ QUEUES-1:0] start_here;
  logic [ QUEUES-1:0] head_waiting;
  logic [ QUEUES-1:0] queue_busy;
  logic [      N-1:0] open_reg;
  logic [CLASS_W-1:0] open_class_reg [N];
  logic [  TAG_W-1:0] open_tag_reg   [N];
  logic [ ADDR_W-1:0] open_index_reg [N];

  always_ff @(posedge clk) begin
    if (rst) begin
      drain_seen_reg <= 1'b0;
    end else if (!cfg_out_enable || ctl_row_discard != '0 || s_tmo_valid != '0) begin
      drain_seen_reg <= 1'b1;
    end
  end

  genvar row;
  genvar class_index;

  generate
    for (row = 0; row < N; row = row + 1) begin : g_row
      wire [ TAG_W-1:0] push_tag;
      wire [ TAG_W-1:0] done_tag;
      wire              push_closed;
      wire              open_closed;
      wire [ADDR_W-1:0] back_index  [CLASSES];

      // The open record wins over the done record for the same tag
      assign push_tag = s_push_tag[row*TAG_W+:TAG_W];
      assign done_tag = s_prog_done_tag[row*TAG_W+:TAG_W];
      assign push_closed = done_tag == push_tag &&
          !(s_prog_open_valid[row] && s_prog_open_tag[row*TAG_W+:TAG_W] == push_tag);
      assign open_closed = open_reg[row] && done_tag == open_tag_reg[row] &&
          !(s_prog_open_valid[row] && s_prog_open_tag[row*TAG_W+:TAG_W] == open_tag_reg[row]);

      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
        localparam INDEX = row * CLASSES + class_index;

        logic [  WORDS_W-1:0] words_reg      [2**ADDR_W];
        logic [  UNITS_W-1:0] units_reg      [2**ADDR_W];
        logic [2**ADDR_W-1:0] mark_reg;
        logic [2**ADDR_W-1:0] complete_reg;
        logic [   ADDR_W-1:0] front_reg;
        logic [   ADDR_W-1:0] back_reg;
        logic [     ADDR_W:0] count_reg;
        logic                 sequence_reg;
        logic [  WORDS_W-1:0] read_count_reg;
        wire                  command_here;
        wire                  push_here;
        wire                  end_here;
        wire  [   ADDR_W-1:0] waiting_index;
        wire  [  WORDS_W-1:0] read_count;
        wire                  set_row;
        wire  [        N-1:0] read_sel;
        wire  [        N-1:0] set_sel;
        wire  [          1:0] word_lane;
        wire  [          7:0] packet_words;
        wire  [          1:0] last_lane;
        wire  [          3:0] lane_pad;

        assign command_here = cmd_lead_sel[row] && m_cmd_class == class_index;
        assign start_here[INDEX] = command_here && m_cmd_first;
        assign end_here = command_here && (m_cmd_last || m_cmd_op == `MCQ_OP_DISCARD);
        assign push_here = s_push_valid[row] && s_push_class[row*CLASS_W+:CLASS_W] == class_index;
        assign read_count = (m_cmd_first ? '0 : read_count_reg) + 1'b1;
        assign waiting_index = front_reg + ADDR_W'(sequence_reg);
        assign head_waiting[INDEX] = count_reg > (ADDR_W + 1)'(sequence_reg) &&
            complete_reg[waiting_index];
        assign queue_busy[INDEX] = count_reg != '0;

        always_ff @(posedge clk) begin
          if (rst) begin
            front_reg      <= '0;
            back_reg       <= '0;
            count_reg      <= '0;
            sequence_reg   <= 1'b0;
            read_count_reg <= '0;
          end else begin
            if (push_here) begin
              words_reg[back_reg] <= s_push_complete[row] ? s_push_words[row*WORDS_W+:WORDS_W] :
                  push_closed ? s_prog_done_words[row*WORDS_W+:WORDS_W] :
                  s_push_words[row*WORDS_W+:WORDS_W];
              mark_reg[back_reg] <= s_push_mark[row];
              units_reg[back_reg] <= s_push_units[row*UNITS_W+:UNITS_W];
              complete_reg[back_reg] <= s_push_complete[row] || push_closed;
              back_reg <= back_reg + 1'b1;
            end
            if (open_closed && open_class_reg[row] == class_index) begin
              words_reg[open_index_reg[row]] <= s_prog_done_words[row*WORDS_W+:WORDS_W];
              complete_reg[open_index_reg[row]] <= 1'b1;
            end
            if (end_here) begin
              front_reg <= front_reg + 1'b1;
            end
            count_reg <= count_reg + (ADDR_W + 1)'(push_here) - (ADDR_W + 1)'(end_here);
            if (command_here) begin
              sequence_reg   <= m_cmd_op == `MCQ_OP_READ && !m_cmd_last;
              read_count_reg <= read_count;
            end
          end
        end

        assign back_index[class_index] = back_reg;

        // Start only a pushed packet, and only once the one before has ended
        a_start_pushed :
        assert property (@(posedge clk) disable iff (rst || !armed)
            start_here[INDEX] |-> count_reg != '0 && !sequence_reg);

        a_read_continues :
        assert property (@(posedge clk) disable iff (rst || !armed)
            command_here && !m_cmd_first |-> sequence_reg && m_cmd_op == `MCQ_OP_READ);

        // A marked packet is discarded, and a discard frees the whole packet
        a_marked_discarded :
        assert property (@(posedge clk) disable iff (rst || !armed)
            start_here[INDEX] && mark_reg[front_reg] |-> m_cmd_op == `MCQ_OP_DISCARD);

        a_discard_words :
        assert property (@(posedge clk) disable iff (rst || !armed)
            start_here[INDEX] && m_cmd_op == `MCQ_OP_DISCARD |->
            complete_reg[front_reg] && m_cmd_words == words_reg[front_reg] &&
            (mark_reg[front_reg] || drain_seen_reg));

        // A read sequence covers exactly the words of the complete packet
        a_read_words :
        assert property (@(posedge clk) disable iff (rst || !armed)
            command_here && m_cmd_op == `MCQ_OP_READ && m_cmd_last |->
            complete_reg[front_reg] && read_count == words_reg[front_reg] &&
            m_cmd_words == words_reg[front_reg]);

        // Word k of an input-gang packet in a port column is read from row
        // 4g + (k mod 4), and the packet's end frees every row of its set
        assign set_row   = row_gang_reg[row] && !col_gang_reg;
        assign word_lane = 2'(read_count - 1'b1);
        assign read_sel  = set_row ? (N'(1) << row) << word_lane : N'(1) << row;
        assign set_sel   = set_row ? N'(15) << row : N'(1) << row;

        a_read_row :
        assert property (@(posedge clk) disable iff (rst || !armed)
            command_here && m_cmd_op == `MCQ_OP_READ |-> m_cmd_sel == read_sel);

        a_discard_row :
        assert property (@(posedge clk) disable iff (rst || !armed)
            command_here && m_cmd_op == `MCQ_OP_DISCARD |-> m_cmd_sel == N'(1) << row);

        a_free_set :
        assert property (@(posedge clk) disable iff (rst || !armed)
            command_here |-> m_cmd_free_sel ==
            ((m_cmd_last || m_cmd_op == `MCQ_OP_DISCARD) ? set_sel : '0));

        a_row_gang :
        assert property (@(posedge clk) disable iff (rst || !armed)
            command_here |-> m_cmd_row_gang == row_gang_reg[row]);

        // The last beat of an output gang marks the lanes past the packet's last word
        assign packet_words = (8'(units_reg[front_reg]) + 8'd7) >> 3;
        assign last_lane = 2'(packet_words - 8'd1);
        assign lane_pad = {last_lane < 3, last_lane < 2, last_lane < 1, 1'b0};

        a_lane_pad :
        assert property (@(posedge clk) disable iff (rst || !armed)
            command_here |-> m_cmd_lane_pad ==
            ((gang_leader && m_cmd_op == `MCQ_OP_READ && m_cmd_last) ? lane_pad : 4'd0));

        // A port row's packet reaches an output gang store-and-forward
        a_gang_store_forward :
        assert property (@(posedge clk) disable iff (rst || !armed)
            start_here[INDEX] && gang_leader && !row_gang_reg[row] |-> complete_reg[front_reg]);
      end

      // Follow the row's packet pushed before its close
      always_ff @(posedge clk) begin
        if (rst) begin
          open_reg[row] <= 1'b0;
        end else if (s_push_valid[row] && !s_push_complete[row] && !push_closed) begin
          open_reg[row]       <= 1'b1;
          open_class_reg[row] <= s_push_class[row*CLASS_W+:CLASS_W];
          open_tag_reg[row]   <= push_tag;
          open_index_reg[row] <= back_index[s_push_class[row*CLASS_W+:CLASS_W]];
        end else if (open_closed) begin
          open_reg[row] <= 1'b0;
        end
      end
    end
  endgenerate

  // Commands of a packet row only, with the read row in the metadata
  logic [ROW_W-1:0] read_row;
  logic [    N-1:0] member_rows;

  always_comb begin
    read_row = '0;
    for (int index = 0; index < N; index++) begin
      if (m_cmd_sel[index]) begin
        read_row = ROW_W'(index);
      end
      member_rows[index] = row_gang_reg[index] && index % 4 != 0;
    end
  end

  a_lead_onehot :
  assert property (@(posedge clk) disable iff (rst || !armed) $onehot0(
      cmd_lead_sel
  ) && (cmd_lead_sel != '0) == (m_cmd_sel != '0));

  a_lead_row :
  assert property (@(posedge clk) disable iff (rst || !armed) (cmd_lead_sel & member_rows) == '0);

  a_meta_row :
  assert property (@(posedge clk) disable iff (rst || !armed)
      m_meta_valid && !m_meta_filler |-> m_meta_row == read_row);

  a_free_alone :
  assert property (@(posedge clk) disable iff (rst || !armed)
      m_cmd_sel == '0 |-> m_cmd_free_sel == '0 && m_cmd_lane_pad == '0);

  // A gang member's scheduler is idle
  a_member_idle :
  assert property (@(posedge clk) disable iff (rst || !armed)
      gang_member |-> m_cmd_sel == '0 && !m_meta_valid && !m_evt_discard);

  a_member_no_push :
  assert property (@(posedge clk) disable iff (rst || !armed) gang_member |-> s_push_valid == '0);

  // Words sent to each egress lane never exceed its FIFO
  // The count per lane adds every word written to the lane's FIFO and
  // subtracts every credit returned, independently of the scheduler's
  // counts. Lanes 1 to 3 count only while the column leads a gang.
  localparam OUT_W = `MCQ_EG_CREDIT_W + 1;
  localparam [OUT_W-1:0] LANE_DEPTH = `MCQ_EG_FIFO_DEPTH;

  logic [OUT_W-1:0] lane_out_reg[4];
  logic [      1:0] lane_return [4];
  wire              lane_write;

  assign lane_write = m_meta_valid && !m_meta_drop;
  assign lane_return[0] = s_eg_credit_return;
  assign lane_return[1] = s_gang_credit_return[1:0];
  assign lane_return[2] = s_gang_credit_return[3:2];
  assign lane_return[3] = s_gang_credit_return[5:4];

  generate
    for (genvar lane = 0; lane < 4; lane++) begin : g_lane
      wire counting;

      assign counting = lane == 0 ? !gang_member : gang_leader;

      always_ff @(posedge clk) begin
        if (rst || !counting) begin
          lane_out_reg[lane] <= '0;
        end else begin
          lane_out_reg[lane] <= lane_out_reg[lane] + OUT_W'(lane_write) - OUT_W'(lane_return[lane]);
        end
      end

      a_lane_fifo :
      assert property (@(posedge clk) disable iff (rst || !armed)
          counting |-> lane_out_reg[lane] + OUT_W'(lane_write) <= LANE_DEPTH);
    end
  endgenerate

  // A next register holds one head of 1 to 10 words, complete if marked
  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_next
      a_next_held :
      assert property (@(posedge clk) disable iff (rst || !armed) $onehot0(
          next_sel_reg[class_index*N+:N]
      ) && next_valid_reg[class_index] == (next_sel_reg[class_index*N+:N] != '0));

      a_next_packet :
      assert property (@(posedge clk) disable iff (rst || !armed)
          next_valid_reg[class_index] |->
          next_words_reg[class_index*WORDS_W+:WORDS_W] != '0 &&
          next_words_reg[class_index*WORDS_W+:WORDS_W] <= `MCQ_MAX_WORDS &&
          (!next_mark_reg[class_index] || next_complete_reg[class_index]));
    end
  endgenerate

  // Wait of a complete head of class 0, and of class 1 with the other classes idle
  // The wait restarts whenever the column has no egress credit, the output
  // is disabled, a row drains or a timeout stands, because the bound holds
  // only while egress credit is available. A gang leader starts a packet only
  // with credit for its whole share on every lane, so its credit counts as
  // available only with the largest share on all four lanes.
  localparam [`MCQ_EG_CREDIT_W-1:0] SHARE_MAX = (`MCQ_MAX_WORDS + 3) / 4;

  wire  credit_free;
  wire  free_run;
  logic others_idle;

  assign credit_free = gang_leader ? credit_reg >= SHARE_MAX &&
      lane_credit_reg[0+:`MCQ_EG_CREDIT_W] >= SHARE_MAX &&
      lane_credit_reg[`MCQ_EG_CREDIT_W+:`MCQ_EG_CREDIT_W] >= SHARE_MAX &&
      lane_credit_reg[2*`MCQ_EG_CREDIT_W+:`MCQ_EG_CREDIT_W] >= SHARE_MAX : credit_reg != '0;
  assign free_run = cfg_out_enable && ctl_row_discard == '0 && s_tmo_valid == '0 && credit_free;

  always_comb begin
    others_idle = 1'b1;
    for (int index = 0; index < QUEUES; index++) begin
      if (index % CLASSES != 1 && queue_busy[index]) begin
        others_idle = 1'b0;
      end
    end
  end

  generate
    for (row = 0; row < N; row = row + 1) begin : g_wait
      logic [WAIT_W-1:0] wait_zero_reg;
      logic [WAIT_W-1:0] wait_one_reg;

      always_ff @(posedge clk) begin
        if (rst) begin
          wait_zero_reg <= '0;
          wait_one_reg  <= '0;
        end else begin
          wait_zero_reg <= free_run && head_waiting[row*CLASSES] && !start_here[row*CLASSES] ?
              wait_zero_reg + 1'b1 : '0;
          wait_one_reg <= free_run && others_idle && head_waiting[row*CLASSES+1] &&
              !start_here[row*CLASSES+1] ? wait_one_reg + 1'b1 : '0;
        end
      end

      a_progress_zero :
      assert property (@(posedge clk) disable iff (rst || !armed) wait_zero_reg <= WAIT_BOUND);

      a_progress_one :
      assert property (@(posedge clk) disable iff (rst || !armed) wait_one_reg <= WAIT_BOUND);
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
    .cmd_lead_sel        (cmd_lead_sel),
    .m_cmd_free_sel      (m_cmd_free_sel),
    .m_cmd_lane_pad      (m_cmd_lane_pad),
    .m_cmd_row_gang      (m_cmd_row_gang),
    .m_cmd_op            (m_cmd_op),
    .m_meta_valid        (m_meta_valid),
    .m_meta_filler       (m_meta_filler),
    .m_meta_drop         (m_meta_drop),
    .m_meta_row          (m_meta_row),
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
    .m_evt_discard_reason(m_evt_discard_reason),
    .s_push_valid        (s_push_valid),
    .s_push_class        (s_push_class),
    .s_push_tag          (s_push_tag),
    .s_push_words        (s_push_words),
    .s_push_units        (s_push_units),
    .s_push_mark         (s_push_mark),
    .s_push_complete     (s_push_complete),
    .s_prog_open_valid   (s_prog_open_valid),
    .s_prog_open_tag     (s_prog_open_tag),
    .s_prog_done_tag     (s_prog_done_tag),
    .s_prog_done_words   (s_prog_done_words),
    .s_tmo_valid         (s_tmo_valid),
    .cfg_out_enable      (cfg_out_enable),
    .ctl_row_discard     (ctl_row_discard),
    .cfg_row_gang        (cfg_row_gang),
    .cfg_col_gang        (cfg_col_gang),
    .cfg_col_lane        (cfg_col_lane),
    .s_eg_credit_return  (s_eg_credit_return),
    .s_gang_credit_return(s_gang_credit_return),
    .m_cmd_class         (m_cmd_class),
    .m_cmd_first         (m_cmd_first),
    .m_cmd_last          (m_cmd_last),
    .m_cmd_words         (m_cmd_words),
    .credit_reg          (u_cmd.credit_reg),
    .lane_credit_reg     (u_cmd.lane_credit_reg),
    .next_sel_reg        (next_sel_reg),
    .next_words_reg      (next_words_reg),
    .next_mark_reg       (next_mark_reg),
    .next_complete_reg   (next_complete_reg)
);
