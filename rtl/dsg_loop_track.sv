// Loop gate and gearshift tracker

module dsg_loop_track
  import dsg_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  dsg_loop_ctl_t              loop_ctl,
    output logic                       gate_q,
    output logic                       gate_rise,
    output logic                       started,
    output logic          [GEAR_W-1:0] gear_count
);

  assign gate_rise = loop_ctl.gate && !gate_q;

  // Follow the gate, the start and the clocks since the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q     <= 1'b0;
      started    <= 1'b0;
      gear_count <= '0;
    end else begin
      gate_q  <= loop_ctl.gate;
      started <= loop_ctl.gate && (started || loop_ctl.start);
      if (loop_ctl.start) begin
        gear_count <= GEAR_W'(1);
      end else if (gear_count != '1) begin
        gear_count <= gear_count + GEAR_W'(1);
      end
    end
  end

  // Unused loop control fields
  // verilator lint_off UNUSEDSIGNAL
  logic unused_ctl;
  assign unused_ctl = ^loop_ctl;
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  assert_started_in_gate :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> gate_q);

  assert_gear_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!loop_ctl.start && gear_count == '1) |=> (gear_count == '1));
`endif

endmodule
