// Register file, channel side

// Assertions are disabled by the resets, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_regs_chan
  import dsg_pkg::*;
#(
    parameter type set_t = dsg_pkg::dsg_set_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  chan_idle,
    input  logic                  commit_valid,
    input  set_t                  commit_set,
    output set_t                  set,
    output logic                  set_load,
    output logic                  zone_busy,
    output logic                  active_send,
    input  logic                  active_busy,
    output logic                  active_valid,
    output logic [ZONE_IDX_W-1:0] active_zone,
    output logic [   EPOCH_W-1:0] active_epoch
);
  // verilator lint_on SYNCASYNCNET

  logic pending;
  logic have_pending;
  logic activate;
  logic report_due;
  logic chan_idle_q;

  // A newer commit replaces a pending one, the bundle output already holds it
  assign have_pending = pending | commit_valid;
  assign activate = have_pending & chan_idle;
  assign zone_busy = have_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending     <= 1'b0;
      set         <= '0;
      set_load    <= 1'b0;
      chan_idle_q <= 1'b0;
    end else begin
      pending     <= have_pending & ~activate;
      set_load    <= activate;
      chan_idle_q <= chan_idle;
      if (activate) begin
        set <= commit_set;
      end
    end
  end

  // Report the active set to the host after each load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_due <= 1'b0;
    end else if (activate) begin
      report_due <= 1'b1;
    end else if (active_send) begin
      report_due <= 1'b0;
    end
  end

  assign active_send  = report_due & ~active_busy & ~activate;
  assign active_valid = set.valid;
  assign active_zone  = set.zone_id;
  assign active_epoch = set.epoch;

`ifndef SYNTHESIS
  // Zone parameters change only between sectors
  set_changes_only_on_load :
  assert property (@(posedge clk) disable iff (!rst_n) !set_load |-> $stable(set));

  load_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) set_load |-> chan_idle_q);

  // Plain forms of the two properties above for the proof
  set_t set_q;

  always_ff @(posedge clk) begin
    set_q <= set;
  end

  set_changes_only_on_load_plain :
  assert property (@(posedge clk) !rst_n || set_load || set == set_q);

  load_only_when_idle_plain :
  assert property (@(posedge clk) !rst_n || !set_load || chan_idle_q);

  loaded_set_valid :
  assert property (@(posedge clk) disable iff (!rst_n) set_load |-> set.valid);
`endif

endmodule
