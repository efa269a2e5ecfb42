// Reset synchronizer

module dsg_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  // Assertions across the design are disabled by this reset, which lint reads as a
  // synchronous use
  // verilator lint_off SYNCASYNCNET
  logic [STAGES-1:0] chain;
  // verilator lint_on SYNCASYNCNET

  // Assert at once, release after STAGES clocks
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_out_n = chain[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "dsg_reset_sync: STAGES must be at least 2");
  end
`endif

endmodule
