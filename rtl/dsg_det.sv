// Windowed soft-output detector

module dsg_det
  import dsg_pkg::*;
#(
  parameter dsg_cfg_t CFG = DSG_LARGE,
  parameter type req_t = dsg_det_req_t,
  parameter type rsp_t = dsg_det_rsp_t
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  req_t                   req,
  output rsp_t                   rsp,
  output dsg_smp_rd_t            smp_rd,
  input  logic [SMP_WORD_W-1:0]  smp_data,
  output dsg_llr_rd_t            ext_rd,
  input  logic [LLR_WORD_W-1:0]  ext_data,
  output dsg_llr_wr_t            chn_wr
);
endmodule
