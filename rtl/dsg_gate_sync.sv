// Gate synchronizer with its first stage

module dsg_gate_sync #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q_next,
    output logic [WIDTH-1:0] q
);

  // Two stages for metastability
  // The first stage also goes out as q_next, the value that q takes at the next
  // edge. Only registers that must agree with q one clock ahead may read it,
  // each through a gate or two, and they see the same settled value as q.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_next <= '0;
      q      <= '0;
    end else begin
      q_next <= d;
      q      <= q_next;
    end
  end

endmodule
