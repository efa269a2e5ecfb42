// Reset bridge between the channel and host domains

// Assertions are disabled by the resets, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_reset_bridge (
    input  logic clk,
    input  logic rst_n,
    input  logic host_clk,
    input  logic host_rst_n,
    output logic chan_rst_n,
    output logic host_core_rst_n,
    output logic chan_xing_rst_n,
    output logic host_xing_rst_n,
    output logic host_chan_reset
);
  // verilator lint_on SYNCASYNCNET

  // Either reset input clears flops in both domains asynchronously. A pulse far shorter
  // than the other clock is then held in that domain's synchronizer until its clock shifts
  // it out, so no event is lost.
  logic any_rst_n;

  assign any_rst_n = rst_n & host_rst_n;

  // Channel core, held by either domain's reset
  dsg_reset_sync u_chan_core (
      .clk      (clk),
      .rst_in_n (any_rst_n),
      .rst_out_n(chan_rst_n)
  );

  // Host core, held by the host reset alone
  dsg_reset_sync u_host_core (
      .clk      (host_clk),
      .rst_in_n (host_rst_n),
      .rst_out_n(host_core_rst_n)
  );

  // Quiet state of each domain, seen in the other
  logic host_quiet;
  logic host_quiet_at_chan;
  logic chan_quiet_at_host;

  dsg_reset_sync u_host_quiet (
      .clk      (host_clk),
      .rst_in_n (any_rst_n),
      .rst_out_n(host_quiet)
  );

  dsg_sync u_host_quiet_sync (
      .clk  (clk),
      .rst_n(any_rst_n),
      .d    (host_quiet),
      .q    (host_quiet_at_chan)
  );

  dsg_sync u_chan_quiet_sync (
      .clk  (host_clk),
      .rst_n(any_rst_n),
      .d    (chan_rst_n),
      .q    (chan_quiet_at_host)
  );

  // Release each end of the crossings once both domains are quiet
  always_ff @(posedge clk or negedge any_rst_n) begin
    if (!any_rst_n) begin
      chan_xing_rst_n <= 1'b0;
    end else begin
      chan_xing_rst_n <= chan_rst_n & host_quiet_at_chan;
    end
  end

  always_ff @(posedge host_clk or negedge any_rst_n) begin
    if (!any_rst_n) begin
      host_xing_rst_n <= 1'b0;
    end else begin
      host_xing_rst_n <= host_quiet & chan_quiet_at_host;
    end
  end

  // Channel reset event as seen by the host
  logic chan_up_at_host;

  dsg_reset_sync u_chan_event (
      .clk      (host_clk),
      .rst_in_n (rst_n),
      .rst_out_n(chan_up_at_host)
  );

  // Hold the event until the crossings are released
  always_ff @(posedge host_clk or negedge host_core_rst_n) begin
    if (!host_core_rst_n) begin
      host_chan_reset <= 1'b0;
    end else if (!chan_up_at_host) begin
      host_chan_reset <= 1'b1;
    end else if (host_xing_rst_n) begin
      host_chan_reset <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Crossings open only after both cores have left reset
  chan_xing_after_core :
  assert property (@(posedge clk) chan_xing_rst_n |-> chan_rst_n);

  host_xing_after_core :
  assert property (@(posedge host_clk) host_xing_rst_n |-> host_quiet);

  chan_event_ends_at_release :
  assert property (@(posedge host_clk) disable iff (!host_core_rst_n) $fell(
      host_chan_reset
  ) |-> host_xing_rst_n);
`endif

endmodule
