// Statistics counters of one port

`include "mcq_defs.vh"

module mcq_stats_port #(
    parameter COUNT_W = 6
) (
    input  wire                                clk,
    input  wire                                rst,
    input  wire                                s_in_valid,
    input  wire [            `MCQ_CLASS_W-1:0] s_in_class,
    input  wire [              `MCQ_LEN_W-1:0] s_in_bytes,
    input  wire                                s_protocol,
    input  wire                                s_disabled,
    input  wire                                s_marked,
    input  wire                                s_link_loss,
    input  wire                                s_length,
    input  wire                                s_plane,
    input  wire [                 COUNT_W-1:0] s_credit_viol_count,
    input  wire                                s_out_valid,
    input  wire [            `MCQ_CLASS_W-1:0] s_out_class,
    input  wire [              `MCQ_LEN_W-1:0] s_out_bytes,
    input  wire                                s_out_poisoned,
    input  wire                                s_discard,
    input  wire [             `MCQ_DISC_W-1:0] s_discard_reason,
    input  wire                                s_data_corr,
    input  wire                                s_data_uncorr,
    input  wire [                 COUNT_W-1:0] s_desc_corr_count,
    input  wire [                 COUNT_W-1:0] s_desc_uncorr_count,
    input  wire                                s_res_valid,
    input  wire [            `MCQ_STAMP_W-1:0] s_res_time,
    input  wire                                s_congested,
    input  wire                                s_read,
    input  wire [                         7:0] s_read_offset,
    output wire [         `MCQ_APB_DATA_W-1:0] m_read_data,
    output wire [`MCQ_BYTES_W-`MCQ_STAT_W-1:0] m_read_high
);

  localparam STAT_W = `MCQ_STAT_W;
  localparam BYTES_W = `MCQ_BYTES_W;
  localparam HIGH_W = BYTES_W - STAT_W;
  localparam DATA_W = `MCQ_APB_DATA_W;
  localparam CLASSES = `MCQ_CLASSES;

  // Event counters from 0x80, one word each
  localparam EVENTS = 19;
  localparam EVT_IN_PROTO = 0;
  localparam EVT_IN_DISABLED = 1;
  localparam EVT_IN_MARKED = 2;
  localparam EVT_IN_CREDIT_VIOL = 3;
  localparam EVT_IN_LINK_LOSS = 4;
  localparam EVT_IN_LENGTH = 5;
  localparam EVT_DISC_MARKED = 6;
  localparam EVT_DISC_ERRORED = 7;
  localparam EVT_DISC_TIMEOUT = 8;
  localparam EVT_DISC_DISABLED = 9;
  localparam EVT_DISC_DRAIN = 10;
  localparam EVT_POISONED = 11;
  localparam EVT_MAX_RES = 12;
  localparam EVT_DATA_CORR = 13;
  localparam EVT_DATA_UNCORR = 14;
  localparam EVT_DESC_CORR = 15;
  localparam EVT_DESC_UNCORR = 16;
  localparam EVT_IN_PLANE = 17;
  localparam EVT_OUT_CONGESTED = 18;
  localparam [15:0] MAX_RES_OFFSET = `MCQ_REG_STAT_MAX_RES;

  // Class counter fields within a 32-byte class block
  localparam [4:0] FIELD_IN_PKTS = 5'h00;
  localparam [4:0] FIELD_IN_BYTES_LO = 5'h04;
  localparam [4:0] FIELD_OUT_PKTS = 5'h0C;
  localparam [4:0] FIELD_OUT_BYTES_LO = 5'h10;

  wire [STAT_W-1:0] one = {{STAT_W - 1{1'b0}}, 1'b1};

  // Count packets and bytes per class
  // One adder per direction serves all four classes, because a port
  // reports at most one packet per direction in a cycle.
  reg [CLASSES*STAT_W-1:0] in_pkts_reg;
  reg [CLASSES*BYTES_W-1:0] in_bytes_reg;
  reg [CLASSES*STAT_W-1:0] out_pkts_reg;
  reg [CLASSES*BYTES_W-1:0] out_bytes_reg;

  wire [STAT_W-1:0] in_pkts_now = in_pkts_reg[s_in_class*STAT_W+:STAT_W];
  wire [BYTES_W-1:0] in_bytes_now = in_bytes_reg[s_in_class*BYTES_W+:BYTES_W];
  wire [STAT_W-1:0] out_pkts_now = out_pkts_reg[s_out_class*STAT_W+:STAT_W];
  wire [BYTES_W-1:0] out_bytes_now = out_bytes_reg[s_out_class*BYTES_W+:BYTES_W];

  always @(posedge clk) begin
    if (rst) begin
      in_pkts_reg   <= {CLASSES * STAT_W{1'b0}};
      in_bytes_reg  <= {CLASSES * BYTES_W{1'b0}};
      out_pkts_reg  <= {CLASSES * STAT_W{1'b0}};
      out_bytes_reg <= {CLASSES * BYTES_W{1'b0}};
    end else begin
      if (s_in_valid) begin
        in_pkts_reg[s_in_class*STAT_W+:STAT_W] <= in_pkts_now + one;
        in_bytes_reg[s_in_class*BYTES_W+:BYTES_W] <= in_bytes_now +
            {{BYTES_W - `MCQ_LEN_W{1'b0}}, s_in_bytes};
      end
      if (s_out_valid) begin
        out_pkts_reg[s_out_class*STAT_W+:STAT_W] <= out_pkts_now + one;
        out_bytes_reg[s_out_class*BYTES_W+:BYTES_W] <= out_bytes_now +
            {{BYTES_W - `MCQ_LEN_W{1'b0}}, s_out_bytes};
      end
    end
  end

  // Gather the increments of the event counters
  // The MAX_RES slot keeps no count, so its increment is never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EVENTS*COUNT_W-1:0] increment;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [COUNT_W-1:0] bit_count;
    input event_bit;
    begin
      bit_count = {{COUNT_W - 1{1'b0}}, event_bit};
    end
  endfunction

  // Decode the discard reason
  // Codes 5 to 7 are not defined and count nowhere.
  localparam REASONS = 1 << `MCQ_DISC_W;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [REASONS-1:0] discard_hit = s_discard ? {{REASONS - 1{1'b0}}, 1'b1} << s_discard_reason :
      {REASONS{1'b0}};
  /* verilator lint_on UNUSEDSIGNAL */

  assign increment[EVT_IN_PROTO*COUNT_W+:COUNT_W] = bit_count(s_protocol);
  assign increment[EVT_IN_DISABLED*COUNT_W+:COUNT_W] = bit_count(s_disabled);
  assign increment[EVT_IN_MARKED*COUNT_W+:COUNT_W] = bit_count(s_marked);
  assign increment[EVT_IN_CREDIT_VIOL*COUNT_W+:COUNT_W] = s_credit_viol_count;
  assign increment[EVT_IN_LINK_LOSS*COUNT_W+:COUNT_W] = bit_count(s_link_loss);
  assign increment[EVT_IN_LENGTH*COUNT_W+:COUNT_W] = bit_count(s_length);
  assign increment[EVT_DISC_MARKED*COUNT_W+:COUNT_W] = bit_count(discard_hit[`MCQ_DISC_MARKED]);
  assign increment[EVT_DISC_ERRORED*COUNT_W+:COUNT_W] = bit_count(discard_hit[`MCQ_DISC_ERRORED]);
  assign increment[EVT_DISC_TIMEOUT*COUNT_W+:COUNT_W] = bit_count(discard_hit[`MCQ_DISC_TIMEOUT]);
  assign increment[EVT_DISC_DISABLED*COUNT_W+:COUNT_W] = bit_count(discard_hit[`MCQ_DISC_DISABLED]);
  assign increment[EVT_DISC_DRAIN*COUNT_W+:COUNT_W] = bit_count(discard_hit[`MCQ_DISC_DRAIN]);
  assign increment[EVT_POISONED*COUNT_W+:COUNT_W] = bit_count(s_out_valid && s_out_poisoned);
  assign increment[EVT_MAX_RES*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
  assign increment[EVT_DATA_CORR*COUNT_W+:COUNT_W] = bit_count(s_data_corr);
  assign increment[EVT_DATA_UNCORR*COUNT_W+:COUNT_W] = bit_count(s_data_uncorr);
  assign increment[EVT_DESC_CORR*COUNT_W+:COUNT_W] = s_desc_corr_count;
  assign increment[EVT_DESC_UNCORR*COUNT_W+:COUNT_W] = s_desc_uncorr_count;
  assign increment[EVT_IN_PLANE*COUNT_W+:COUNT_W] = bit_count(s_plane);
  assign increment[EVT_OUT_CONGESTED*COUNT_W+:COUNT_W] = bit_count(s_congested);

  // Add the increments
  reg [EVENTS*STAT_W-1:0] event_reg;

  genvar index;

  generate
    for (index = 0; index < EVENTS; index = index + 1) begin : g_event
      if (index == EVT_MAX_RES) begin : g_max_res

        // Keep the largest residence time, restarting from a read
        // A read clears the maximum, and a residence reported in the cycle of
        // the read starts the new maximum, so that it is not lost.
        wire [`MCQ_STAMP_W-1:0] max_res = event_reg[index*STAT_W+:`MCQ_STAMP_W];
        wire clear = s_read && s_read_offset == MAX_RES_OFFSET[7:0];
        wire larger = s_res_valid && s_res_time > max_res;

        always @(posedge clk) begin
          if (rst) begin
            event_reg[index*STAT_W+:STAT_W] <= {STAT_W{1'b0}};
          end else if (clear) begin
            event_reg[index*STAT_W+:`MCQ_STAMP_W] <= s_res_valid ? s_res_time :
                {`MCQ_STAMP_W{1'b0}};
          end else if (larger) begin
            event_reg[index*STAT_W+:`MCQ_STAMP_W] <= s_res_time;
          end
        end
      end else begin : g_count
        wire [COUNT_W-1:0] step = increment[index*COUNT_W+:COUNT_W];

        always @(posedge clk) begin
          if (rst) begin
            event_reg[index*STAT_W+:STAT_W] <= {STAT_W{1'b0}};
          end else if (step != {COUNT_W{1'b0}}) begin
            event_reg[index*STAT_W+:STAT_W] <= event_reg[index*STAT_W+:STAT_W] +
                {{STAT_W - COUNT_W{1'b0}}, step};
          end
        end
      end
    end
  endgenerate

  // Select the word read
  wire class_block = !s_read_offset[7];
  wire [1:0] read_class = s_read_offset[6:5];
  wire [4:0] read_field = s_read_offset[4:0];
  wire [4:0] read_event = s_read_offset[6:2];

  wire [BYTES_W-1:0] read_in_bytes = in_bytes_reg[read_class*BYTES_W+:BYTES_W];
  wire [BYTES_W-1:0] read_out_bytes = out_bytes_reg[read_class*BYTES_W+:BYTES_W];

  reg [DATA_W-1:0] read_value;
  reg [HIGH_W-1:0] high_value;

  always @* begin
    read_value = {DATA_W{1'b0}};
    high_value = {HIGH_W{1'b0}};
    if (class_block) begin
      case (read_field)
        FIELD_IN_PKTS: read_value = in_pkts_reg[read_class*STAT_W+:STAT_W];
        FIELD_IN_BYTES_LO: begin
          read_value = read_in_bytes[STAT_W-1:0];
          high_value = read_in_bytes[BYTES_W-1:STAT_W];
        end
        FIELD_OUT_PKTS: read_value = out_pkts_reg[read_class*STAT_W+:STAT_W];
        FIELD_OUT_BYTES_LO: begin
          read_value = read_out_bytes[STAT_W-1:0];
          high_value = read_out_bytes[BYTES_W-1:STAT_W];
        end
        default: read_value = {DATA_W{1'b0}};
      endcase
    end else if (read_event < EVENTS) begin
      read_value = event_reg[read_event*STAT_W+:STAT_W];
    end
  end

  // Register the read word, zero unless this port is read
  reg [DATA_W-1:0] read_data_reg;
  reg [HIGH_W-1:0] read_high_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_data_reg <= {DATA_W{1'b0}};
      read_high_reg <= {HIGH_W{1'b0}};
    end else if (s_read) begin
      read_data_reg <= read_value;
      read_high_reg <= high_value;
    end else begin
      read_data_reg <= {DATA_W{1'b0}};
      read_high_reg <= {HIGH_W{1'b0}};
    end
  end

  assign m_read_data = read_data_reg;
  assign m_read_high = read_high_reg;

endmodule
