// Servo unit held in reset for its first clock

module srv_reset_formal
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  dsg_srv_fmt_t                                     fmt,
    input  logic            [     SRV_STEP_W-1:0]            step,
    input  logic                                             set_valid,
    input  logic                                             srv_gate,
    input  logic                                             srv_gate_next,
    input  logic                                             acq_idle,
    input  logic                                             wr_idle,
    input  logic            [DSG_BUILD.lanes-1:0][SMP_W-1:0] dfe_sample,
    input  logic                                             dfe_valid,
    output logic                                             srv_hold,
    output logic                                             srv_idle,
    output logic                                             res_send,
    output dsg_srv_result_t                                  res,
    input  logic                                             res_busy
);

  // Reset in the first clock, free afterwards
  logic started = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign unit_rst_n = started && rst_n;

  // Unit
  dsg_srv dut (
      .clk          (clk),
      .rst_n        (unit_rst_n),
      .fmt          (fmt),
      .step         (step),
      .set_valid    (set_valid),
      .srv_gate     (srv_gate),
      .srv_gate_next(srv_gate_next),
      .acq_idle     (acq_idle),
      .wr_idle      (wr_idle),
      .dfe_sample   (dfe_sample),
      .dfe_valid    (dfe_valid),
      .srv_hold     (srv_hold),
      .srv_idle     (srv_idle),
      .res_send     (res_send),
      .res          (res),
      .res_busy     (res_busy)
  );

endmodule
