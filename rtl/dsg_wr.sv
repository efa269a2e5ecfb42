// Write path encoder and framer

module dsg_wr
  import dsg_pkg::*;
#(
  parameter dsg_cfg_t CFG = DSG_LARGE
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                chan_xing_rst_n,
  input  dsg_set_t                            set,
  input  logic                                write_gate,
  input  logic                                read_gate,
  input  logic                                zone_busy,
  output logic                                wd_valid,
  output logic [CFG.lanes-1:0]                wd_nrz,
  output logic [CFG.lanes-1:0][PRECOMP_W-1:0] wd_precomp,
  output logic                                idle,
  output logic                                status_valid,
  output dsg_wr_status_t                      status,
  input  logic                                host_clk,
  input  logic                                host_rst_n,
  input  logic                                host_xing_rst_n,
  input  logic                                s_axis_tvalid,
  output logic                                s_axis_tready,
  input  logic [AXIS_W-1:0]                   s_axis_tdata,
  input  logic                                s_axis_tlast
);
endmodule
