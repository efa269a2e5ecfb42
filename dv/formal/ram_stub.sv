// Memory stand-ins for the proofs

// The proofs are about ownership and order, so the memories hold no data
module dsg_ram_1rw #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);
  assign rdata = '0;
endmodule

module dsg_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);
  assign rdata = '0;
endmodule
