// Gate synchronizer

module dsg_gate_sync #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // First stage, read by nothing but the second
  logic [WIDTH-1:0] meta;

  // Two stages for metastability
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta <= RESET;
      q    <= RESET;
    end else begin
      meta <= d;
      q    <= meta;
    end
  end

endmodule
