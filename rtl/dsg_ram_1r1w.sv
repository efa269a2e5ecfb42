// Two-port RAM wrapper, one read and one write port

module dsg_ram_1r1w #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              re,
  input  logic [ADDR_W-1:0] raddr,
  output logic [WIDTH-1:0]  rdata,
  input  logic              we,
  input  logic [ADDR_W-1:0] waddr,
  input  logic [WIDTH-1:0]  wdata
);

  logic [WIDTH-1:0] mem [DEPTH];

  // Read returns the old word when both ports meet on one address
  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

`ifndef SYNTHESIS
  read_in_range : assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH));
  write_in_range : assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH));
`endif

endmodule
