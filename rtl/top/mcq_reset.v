// Reset sequencing

module mcq_reset (
    input  wire core_clk,
    input  wire core_rst_n,
    input  wire link_clk,
    input  wire link_rst_n,
    output wire core_rst,
    output wire link_core_rst,
    output wire link_rst,
    output wire core_link_rst,
    output wire link_port_hold
);

  wire core_run_core;
  wire core_run_link;
  wire link_run_link;
  wire link_run_core;
  wire link_core_rst_core;

  reg  core_rst_reg;
  reg  link_core_rst_reg;
  reg  link_rst_reg;
  reg  link_port_hold_reg;

  // Synchronize the reset inputs
  // The synchronizer flops take no reset of their own. A low input flushes
  // through them in two clocks, so a reset held for four cycles of the slower
  // clock leaves every output known even from an unknown power-up state.
  mcq_sync2 #(
      .WIDTH(1)
  ) u_core_in_core_sync (
      .clk(core_clk),
      .rst(1'b0),
      .d  (core_rst_n),
      .q  (core_run_core)
  );

  mcq_sync2 #(
      .WIDTH(1)
  ) u_core_in_link_sync (
      .clk(link_clk),
      .rst(1'b0),
      .d  (core_rst_n),
      .q  (core_run_link)
  );

  mcq_sync2 #(
      .WIDTH(1)
  ) u_link_in_link_sync (
      .clk(link_clk),
      .rst(1'b0),
      .d  (link_rst_n),
      .q  (link_run_link)
  );

  // Sample the link reset pin in the core clock
  // The gang switch control holds a switch off while this copy is high. It is
  // taken from the pin rather than from the link-side reset register, so it
  // rises several core cycles before the first reset marker can reach the
  // core, which needs at least two more link cycles and the FIFO pointer
  // synchronizer.
  mcq_sync2 #(
      .WIDTH(1)
  ) u_link_in_core_sync (
      .clk(core_clk),
      .rst(1'b0),
      .d  (link_rst_n),
      .q  (link_run_core)
  );

  // Register the link-side resets and the port hold
  // The hold is high in exactly the link cycles in which either link-side
  // reset is, and it is a register of its own so that the port gating is
  // timed as ordinary logic rather than as a reset net.
  always @(posedge link_clk) begin
    link_core_rst_reg  <= !core_run_link;
    link_rst_reg       <= !link_run_link;
    link_port_hold_reg <= !core_run_link || !link_run_link;
  end

  // Return the link copy of the core reset
  mcq_sync2 #(
      .WIDTH(1)
  ) u_link_core_back_sync (
      .clk(core_clk),
      .rst(1'b0),
      .d  (link_core_rst_reg),
      .q  (link_core_rst_core)
  );

  // Enter the core reset after the link side, leave it after the link side
  // The core half of an egress FIFO must not reset its write pointer while
  // the link half still reads, or the link half would take stale entries as
  // new words. A core reset therefore starts only once the link copy has
  // come back, and ends only when both the pin and the link copy are clear.
  always @(posedge core_clk) begin
    core_rst_reg <= link_core_rst_core || (core_rst_reg && !core_run_core);
  end

  assign core_rst       = core_rst_reg;
  assign link_core_rst  = link_core_rst_reg;
  assign link_rst       = link_rst_reg;
  assign core_link_rst  = !link_run_core;
  assign link_port_hold = link_port_hold_reg;

endmodule
