// Proof harness for the delayed gate of the servo symbol stage

module srv_sym_gate_formal
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
(
    input logic                                          clk,
    input logic                                          gate_in,
    input logic                                          host_reset_in,
    input logic                                          set_valid_in,
    input logic                                          acq_idle_in,
    input logic                                          wr_idle_in,
    input logic                                          busy_in,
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
      .res_busy     (busy_in)
  );

  // Follow the symbol stage's view of the delayed gate, as the unit's own
  // concurrent assertion does, because the proof reads no concurrent SVA
  logic cleared;
  logic phased;
  logic fallen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared <= 1'b0;
      phased  <= 1'b0;
      fallen  <= 1'b0;
    end else if (dut.start_q) begin
      cleared <= 1'b1;
      phased  <= 1'b0;
      fallen  <= 1'b0;
    end else begin
      if (dut.sym_start) begin
        phased <= 1'b1;
      end
      if ((dut.sym_start || phased) && !dut.dly_gate) begin
        fallen <= 1'b1;
      end
    end
  end

  // Check the gate rule and reach its cases
  always_comb begin
    if (rst_n) begin
      if (!dut.start_q && (!cleared || fallen)) begin
        assert (!dut.dly_gate);
      end
      cover (fallen && dut.start_q);
      cover (dut.sym_start && dut.dly_gate);
    end
  end

endmodule
