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

  // Catch a reset of either input in the host domain
  // The catcher and host_ack are the only host flops that rst_n clears, and they feed only
  // synchronizer stages, so the host logic sees a channel reset on a host clock edge
  // however short the pulse is.
  logic host_catch;

  always_ff @(posedge host_clk or negedge any_rst_n) begin
    if (!any_rst_n) begin
      host_catch <= 1'b0;
    end else begin
      host_catch <= 1'b1;
    end
  end

  // Pass the event on through two host stages
  logic host_stage;
  logic chan_quiet_at_host;

  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      host_stage <= 1'b0;
    end else begin
      host_stage <= host_catch;
    end
  end

  dsg_sync u_chan_quiet_sync (
      .clk  (host_clk),
      .rst_n(host_rst_n),
      .d    (chan_rst_n),
      .q    (chan_quiet_at_host)
  );

  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      host_xing_rst_n <= 1'b0;
    end else begin
      host_xing_rst_n <= host_stage & chan_quiet_at_host;
    end
  end

  // Acknowledge the host end's reset to the channel
  // Acknowledge only from the clock after the catcher rises. In the clock in which it
  // rises, a low host_xing_rst_n can be left from an earlier reset and be released at that
  // edge, with this reset still ahead of the host end.
  logic host_ack;
  logic host_ack_at_chan;

  always_ff @(posedge host_clk or negedge any_rst_n) begin
    if (!any_rst_n) begin
      host_ack <= 1'b0;
    end else begin
      host_ack <= host_ack | (host_catch & ~host_xing_rst_n);
    end
  end

  dsg_sync u_host_ack_sync (
      .clk  (clk),
      .rst_n(any_rst_n),
      .d    (host_ack),
      .q    (host_ack_at_chan)
  );

  // Release the channel end once the host end has been reset for this event
  always_ff @(posedge clk or negedge any_rst_n) begin
    if (!any_rst_n) begin
      chan_xing_rst_n <= 1'b0;
    end else begin
      chan_xing_rst_n <= chan_rst_n & host_ack_at_chan;
    end
  end

  // Hold the channel reset event for the host until the crossings are released
  always_ff @(posedge host_clk or negedge host_core_rst_n) begin
    if (!host_core_rst_n) begin
      host_chan_reset <= 1'b0;
    end else if (!host_stage) begin
      host_chan_reset <= 1'b1;
    end else if (host_xing_rst_n) begin
      host_chan_reset <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Release order
  chan_xing_after_core :
  assert property (@(posedge clk) chan_xing_rst_n |-> chan_rst_n);

  chan_xing_after_ack :
  assert property (@(posedge clk) disable iff (!any_rst_n) $rose(
      chan_xing_rst_n
  ) |-> $past(
      host_ack_at_chan
  ));

  host_xing_after_chan_core :
  assert property (@(posedge host_clk) disable iff (!host_rst_n) $rose(
      host_xing_rst_n
  ) |-> $past(
      host_stage
  ) && $past(
      chan_quiet_at_host
  ));

  // Once acknowledged, the host end is not reset again by the same event. A reset input
  // that falls in between clears host_ack.
  host_end_stays_after_ack :
  assert property (@(posedge host_clk) host_ack && host_xing_rst_n |=> host_xing_rst_n || !host_ack);

  // The host end changes only at a rising host clock edge while host_rst_n is high
  realtime host_edge_time;

  initial forever @(posedge host_clk) host_edge_time = $realtime;

  always @(host_xing_rst_n) begin
    if (host_rst_n === 1'b1) begin
      host_xing_on_edge : assert ($realtime == host_edge_time);
    end
  end

  // Channel reset event
  chan_event_with_host_end :
  assert property (@(posedge host_clk) disable iff (!host_core_rst_n) $rose(
      host_chan_reset
  ) |-> !host_xing_rst_n);

  chan_event_ends_at_release :
  assert property (@(posedge host_clk) disable iff (!host_core_rst_n) $fell(
      host_chan_reset
  ) |-> host_xing_rst_n);
`endif

endmodule
