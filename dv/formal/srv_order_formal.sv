// Proof harness for servo result order

module srv_order_formal
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
(
    input logic                                          clk,
    input logic                                          gate_in,
    input logic                                          host_reset_in,
    input logic                                          set_valid_in,
    input logic                                          acq_idle_in,
    input logic                                          wr_idle_in,
    input logic                                          busy_init_in,
    input logic                                          busy_hold_in,
    input dsg_srv_fmt_t                                  fmt_in,
    input logic         [     SRV_STEP_W-1:0]            step_in,
    input logic         [DSG_SMALL.lanes-1:0][SMP_W-1:0] sample_in
);

  // Reset in the first clock only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Gate synchronizer, its first stage free
  logic srv_gate = 1'b0;

  always_ff @(posedge clk) begin
    srv_gate <= gate_in;
  end

  // Unit
  logic            srv_hold;
  logic            srv_idle;
  logic            res_send;
  dsg_srv_result_t res;
  logic            res_busy;

  dsg_srv #(
      .CFG(DSG_SMALL)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .fmt          (fmt_in),
      .step         (step_in),
      .set_valid    (set_valid_in),
      .srv_gate     (srv_gate),
      .host_in_reset(host_reset_in),
      .acq_idle     (acq_idle_in),
      .wr_idle      (wr_idle_in),
      .dfe_sample   (sample_in),
      .dfe_valid    (1'b1),
      .srv_hold     (srv_hold),
      .srv_idle     (srv_idle),
      .res_send     (res_send),
      .res          (res),
      .res_busy     (res_busy)
  );

  // Abstract crossing: busy from the clock after a send for any number of clocks
  logic busy_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!started) begin
      busy_q <= busy_init_in;
    end else if (res_send) begin
      busy_q <= 1'b1;
    end else if (!busy_hold_in) begin
      busy_q <= 1'b0;
    end
  end

  assign res_busy = busy_q;

  // Scenarios the proof must reach
  always_comb begin
    if (rst_n) begin
      cover (res_send && dut.u_order_check.ref_refused);
      cover (res_send && (res.status == SRV_OK));
      cover (res_send && (res.status == SRV_SAM_MISSED));
      cover (res_send && (res.status == SRV_GATE_DROP));
      cover (dut.u_order_check.rise && !set_valid_in);
      cover (res_send && (dut.u_order_check.gate_tag == 3'd3));
      cover (dut.end_valid && res_busy);
    end
  end

endmodule
