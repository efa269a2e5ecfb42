// Register block cover points

module dsg_cover_regs
  import dsg_pkg::*;
(
    input logic                  host_clk,
    input logic                  host_rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [           3:0] pstrb,
    input logic                  pready,
    input logic                  pslverr
);

  localparam logic [APB_ADDR_W-1:0] ADDR_SM_LEN = 12'h01C;

  logic error;
  logic sm_len_write;

  assign error = host_rst_n && psel && penable && pready && pslverr;
  assign sm_len_write = pwrite && paddr == ADDR_SM_LEN && pstrb[0];

  // Error causes
  pslverr_unaligned :
  cover property (@(posedge host_clk) error && paddr[1:0] != 2'b00);
  pslverr_unlisted :
  cover property (@(posedge host_clk) error && paddr[1:0] == 2'b00 && !sm_len_write);
  pslverr_sm_len :
  cover property (@(posedge host_clk) error && sm_len_write);

endmodule

bind dsg_regs dsg_cover_regs u_cover_regs (
    .host_clk  (host_clk),
    .host_rst_n(host_rst_n),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pstrb     (pstrb),
    .pready    (pready),
    .pslverr   (pslverr)
);
