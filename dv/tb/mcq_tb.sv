// Top-level test harness

`include "mcq_defs.vh"

// Split one port out of the flattened vectors
`define MCQ_TB_PORT(p) \
  logic [`MCQ_WORD_W-1:0] s_axis_p``p``_tdata; \
  logic s_axis_p``p``_tvalid; \
  logic s_axis_p``p``_tready; \
  logic s_axis_p``p``_tlast; \
  logic s_axis_p``p``_tuser; \
  logic [`MCQ_WORD_W-1:0] m_axis_p``p``_tdata; \
  logic m_axis_p``p``_tvalid; \
  logic m_axis_p``p``_tready; \
  logic m_axis_p``p``_tlast; \
  logic m_axis_p``p``_tuser; \
  logic [`MCQ_CREDIT_W-1:0] m_credit_p``p``_tdata; \
  logic m_credit_p``p``_tvalid; \
  logic m_credit_p``p``_tready; \
  if (p < NUM_PORTS) begin : g_port_``p`` \
    assign s_axis_tdata[p*`MCQ_WORD_W+:`MCQ_WORD_W] = s_axis_p``p``_tdata; \
    assign s_axis_tvalid[p] = s_axis_p``p``_tvalid; \
    assign s_axis_tlast[p] = s_axis_p``p``_tlast; \
    assign s_axis_tuser[p] = s_axis_p``p``_tuser; \
    assign s_axis_p``p``_tready = s_axis_tready[p]; \
    assign m_axis_p``p``_tdata = m_axis_tdata[p*`MCQ_WORD_W+:`MCQ_WORD_W]; \
    assign m_axis_p``p``_tvalid = m_axis_tvalid[p]; \
    assign m_axis_p``p``_tlast = m_axis_tlast[p]; \
    assign m_axis_p``p``_tuser = m_axis_tuser[p]; \
    assign m_axis_tready[p] = m_axis_p``p``_tready; \
    assign m_credit_p``p``_tdata = m_credit_tdata[p*`MCQ_CREDIT_W+:`MCQ_CREDIT_W]; \
    assign m_credit_p``p``_tvalid = m_credit_tvalid[p]; \
    assign m_credit_tready[p] = m_credit_p``p``_tready; \
  end else begin : g_unused_``p`` \
    assign s_axis_p``p``_tready = 1'b0; \
    assign m_axis_p``p``_tdata = '0; \
    assign m_axis_p``p``_tvalid = 1'b0; \
    assign m_axis_p``p``_tlast = 1'b0; \
    assign m_axis_p``p``_tuser = 1'b0; \
    assign m_credit_p``p``_tdata = '0; \
    assign m_credit_p``p``_tvalid = 1'b0; \
  end

module mcq_tb (
    input  logic                       core_clk,
    input  logic                       core_rst_n,
    input  logic                       link_clk,
    input  logic                       link_rst_n,
    input  logic [`MCQ_APB_ADDR_W-1:0] s_apb_paddr,
    input  logic                       s_apb_psel,
    input  logic                       s_apb_penable,
    input  logic                       s_apb_pwrite,
    input  logic [`MCQ_APB_DATA_W-1:0] s_apb_pwdata,
    input  logic [                3:0] s_apb_pstrb,
    input  logic [                2:0] s_apb_pprot,
    output logic [`MCQ_APB_DATA_W-1:0] s_apb_prdata,
    output logic                       s_apb_pready,
    output logic                       s_apb_pslverr,
    output logic                       irq
);

  localparam int NUM_PORTS = `MCQ_NUM_PORTS;

  // Flattened port vectors, also read by the testbench monitors
  logic [NUM_PORTS*`MCQ_WORD_W-1:0] s_axis_tdata;
  logic [NUM_PORTS-1:0] s_axis_tvalid;
  logic [NUM_PORTS-1:0] s_axis_tready;
  logic [NUM_PORTS-1:0] s_axis_tlast;
  logic [NUM_PORTS-1:0] s_axis_tuser;
  logic [NUM_PORTS*`MCQ_WORD_W-1:0] m_axis_tdata;
  logic [NUM_PORTS-1:0] m_axis_tvalid;
  logic [NUM_PORTS-1:0] m_axis_tready;
  logic [NUM_PORTS-1:0] m_axis_tlast;
  logic [NUM_PORTS-1:0] m_axis_tuser;
  logic [NUM_PORTS*`MCQ_CREDIT_W-1:0] m_credit_tdata;
  logic [NUM_PORTS-1:0] m_credit_tvalid;
  logic [NUM_PORTS-1:0] m_credit_tready;

  // Per-port signals for the stream drivers
  `MCQ_TB_PORT(0)
  `MCQ_TB_PORT(1)
  `MCQ_TB_PORT(2)
  `MCQ_TB_PORT(3)
  `MCQ_TB_PORT(4)
  `MCQ_TB_PORT(5)
  `MCQ_TB_PORT(6)
  `MCQ_TB_PORT(7)
  `MCQ_TB_PORT(8)
  `MCQ_TB_PORT(9)
  `MCQ_TB_PORT(10)
  `MCQ_TB_PORT(11)
  `MCQ_TB_PORT(12)
  `MCQ_TB_PORT(13)
  `MCQ_TB_PORT(14)
  `MCQ_TB_PORT(15)
  `MCQ_TB_PORT(16)
  `MCQ_TB_PORT(17)
  `MCQ_TB_PORT(18)
  `MCQ_TB_PORT(19)
  `MCQ_TB_PORT(20)
  `MCQ_TB_PORT(21)
  `MCQ_TB_PORT(22)
  `MCQ_TB_PORT(23)
  `MCQ_TB_PORT(24)
  `MCQ_TB_PORT(25)
  `MCQ_TB_PORT(26)
  `MCQ_TB_PORT(27)
  `MCQ_TB_PORT(28)
  `MCQ_TB_PORT(29)
  `MCQ_TB_PORT(30)
  `MCQ_TB_PORT(31)

  mcq_top u_top (
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .link_clk       (link_clk),
      .link_rst_n     (link_rst_n),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .m_credit_tdata (m_credit_tdata),
      .m_credit_tvalid(m_credit_tvalid),
      .m_credit_tready(m_credit_tready),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq)
  );

  // Egress packet framing at the ports
  logic [NUM_PORTS-1:0] egress_open;
  logic [NUM_PORTS-1:0] egress_stalled;
  logic                 ports_in_reset;
  logic                 reset_seen;

  assign ports_in_reset = !core_rst_n || !link_rst_n;

  // Hold the checks off until the first reset, because the framing flops and
  // the reset inputs start from random values and can meet a clock edge at
  // time 0 before cocotb drives the resets.
  initial reset_seen = 1'b0;

  always_ff @(posedge link_clk) begin
    if (ports_in_reset) reset_seen <= 1'b1;
  end

  always_ff @(posedge link_clk) begin
    if (ports_in_reset) begin
      egress_open    <= '0;
      egress_stalled <= '0;
    end else begin
      egress_open    <= (egress_open | (m_axis_tvalid & m_axis_tready))
                        & ~(m_axis_tvalid & m_axis_tready & m_axis_tlast);
      egress_stalled <= m_axis_tvalid & ~m_axis_tready;
    end
  end

  // Check the no-gap rule and the hold of a stalled word at every egress port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_egress_check
    assert property (@(posedge link_clk) disable iff (ports_in_reset || !reset_seen)
        egress_open[port] |-> m_axis_tvalid[port])
    else $error("egress port %0d: tvalid low inside a packet", port);

    assert property (@(posedge link_clk) disable iff (ports_in_reset || !reset_seen)
        egress_stalled[port] |-> m_axis_tvalid[port])
    else $error("egress port %0d: tvalid dropped before the word moved", port);

    assert property (@(posedge link_clk) disable iff (ports_in_reset || !reset_seen)
        egress_stalled[port] |-> $stable(m_axis_tdata[port*`MCQ_WORD_W+:`MCQ_WORD_W]))
    else $error("egress port %0d: stalled word changed before it moved", port);

    assert property (@(posedge link_clk) disable iff (ports_in_reset || !reset_seen)
        m_axis_tvalid[port] && m_axis_tuser[port] |-> m_axis_tlast[port])
    else $error("egress port %0d: tuser high on a word that is not last", port);
  end

endmodule

`undef MCQ_TB_PORT
