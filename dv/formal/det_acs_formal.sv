// Path metric bound of the detector

module det_acs_formal
  import dsg_det_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          init,
    input logic    [3:0] start_state,
    input logic          step,
    input det_bm_t       bm
);

  logic [STATES-1:0][ PM_W-1:0] metric;
  logic [STATES-1:0]            decision;
  logic [STATES-1:0][REL_W-1:0] delta;
  logic                         first = 1'b1;

  // Leave branch metrics, init and step free
  dsg_det_acs #(
      .KNOWN_START(1'b1)
  ) u_acs (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (init),
      .start_state(start_state),
      .step       (step),
      .bm         (bm),
      .metric     (metric),
      .decision   (decision),
      .delta      (delta)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      assume (!rst_n);
    end
  end

endmodule
