// Proof harness for the channel-side zone set

module regs_set_formal
  import dsg_pkg::*;
(
    input logic     clk,
    input logic     reset_in,
    input logic     chan_idle,
    input logic     commit_valid,
    input dsg_set_t commit_set,
    input logic     active_busy
);

  // Hold reset in the first clock, leave it free afterwards
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started && !reset_in;

  dsg_set_t                  set;
  logic                      set_load;
  logic                      zone_busy;
  logic                      active_send;
  logic                      active_valid;
  logic     [ZONE_IDX_W-1:0] active_zone;
  logic     [   EPOCH_W-1:0] active_epoch;

  dsg_regs_chan dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .chan_idle   (chan_idle),
      .commit_valid(commit_valid),
      .commit_set  (commit_set),
      .set         (set),
      .set_load    (set_load),
      .zone_busy   (zone_busy),
      .active_send (active_send),
      .active_busy (active_busy),
      .active_valid(active_valid),
      .active_zone (active_zone),
      .active_epoch(active_epoch)
  );

  // Sample the previous clock
  dsg_set_t set_q;
  logic     idle_q;
  logic     run_q = 1'b0;

  always_ff @(posedge clk) begin
    set_q  <= set;
    idle_q <= chan_idle;
    run_q  <= rst_n;
  end

  // The set changes only with set_load, and set_load follows an idle clock
  always_comb begin
    if (rst_n && run_q) begin
      assert (set_load || set == set_q);
      assert (!set_load || idle_q);
      assert (set == set_q || idle_q);
    end
  end

endmodule
