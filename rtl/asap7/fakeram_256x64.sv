// Simulation model of the ASAP7 fakeram_256x64 macro

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[256];

  // Write or read one word, the output holds in every other clock
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
