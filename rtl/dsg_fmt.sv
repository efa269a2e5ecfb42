// Sector output formatter and read stream

module dsg_fmt
  import dsg_pkg::*;
#(
  parameter dsg_cfg_t CFG = DSG_LARGE
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   chan_xing_rst_n,
  input  logic                   rec_valid,
  input  dsg_rec_t               rec,
  output logic                   rec_take,
  output logic                   rec_release,
  output dsg_res_rd_t            res_rd,
  input  logic [RES_WORD_W-1:0]  res_data,
  input  logic                   host_clk,
  input  logic                   host_rst_n,
  input  logic                   host_xing_rst_n,
  input  logic                   host_chan_reset,
  output logic                   m_axis_tvalid,
  input  logic                   m_axis_tready,
  output logic [AXIS_W-1:0]      m_axis_tdata,
  output logic                   m_axis_tlast,
  output logic                   stat_valid,
  output dsg_status_t            stat
);
endmodule
