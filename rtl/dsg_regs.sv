// APB4 registers and zone table

module dsg_regs
  import dsg_pkg::*;
#(
  parameter dsg_cfg_t CFG = DSG_LARGE
) (
  input  logic                  host_clk,
  input  logic                  host_rst_n,
  input  logic                  host_xing_rst_n,
  input  logic                  host_chan_reset,
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [APB_ADDR_W-1:0] paddr,
  input  logic [31:0]           pwdata,
  input  logic [3:0]            pstrb,
  input  logic [2:0]            pprot,
  output logic                  pready,
  output logic [31:0]           prdata,
  output logic                  pslverr,
  output logic                  irq,
  input  logic                  stat_valid,
  input  dsg_status_t           stat,
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  chan_xing_rst_n,
  input  logic                  chan_idle,
  output dsg_set_t              set,
  output logic                  set_load,
  output logic                  zone_busy,
  input  logic                  overrun_pulse,
  input  logic                  wr_status_valid,
  input  dsg_wr_status_t        wr_status
);
endmodule
