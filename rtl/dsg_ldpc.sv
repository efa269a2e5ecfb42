// Layered min-sum LDPC decoder

module dsg_ldpc
  import dsg_pkg::*;
#(
  parameter dsg_cfg_t CFG = DSG_LARGE,
  parameter type req_t = dsg_dec_req_t,
  parameter type rsp_t = dsg_dec_rsp_t
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  req_t                   req,
  output rsp_t                   rsp,
  output dsg_llr_rd_t            chn_rd,
  input  logic [LLR_WORD_W-1:0]  chn_data,
  output dsg_llr_wr_t            ext_wr,
  output dsg_res_wr_t            res_wr
);
endmodule
