// Four-sector buffer and iteration scheduler

module dsg_sbuf
  import dsg_pkg::*;
#(
  parameter dsg_cfg_t CFG = DSG_LARGE,
  parameter type cap_req_t = dsg_cap_req_t,
  parameter type cap_rsp_t = dsg_cap_rsp_t,
  parameter type det_req_t = dsg_det_req_t,
  parameter type det_rsp_t = dsg_det_rsp_t,
  parameter type dec_req_t = dsg_dec_req_t,
  parameter type dec_rsp_t = dsg_dec_rsp_t
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  dsg_set_t                            set,
  input  cap_req_t                            cap_req,
  input  logic [CFG.lanes-1:0][EQ_W:0]        cap_sample,
  output cap_rsp_t                            cap_rsp,
  output det_req_t                            det_req,
  input  det_rsp_t                            det_rsp,
  input  dsg_smp_rd_t                         det_smp_rd,
  output logic [SMP_WORD_W-1:0]               det_smp_data,
  input  dsg_llr_rd_t                         det_ext_rd,
  output logic [LLR_WORD_W-1:0]               det_ext_data,
  input  dsg_llr_wr_t                         det_chn_wr,
  output dec_req_t                            dec_req,
  input  dec_rsp_t                            dec_rsp,
  input  dsg_llr_rd_t                         dec_chn_rd,
  output logic [LLR_WORD_W-1:0]               dec_chn_data,
  input  dsg_llr_wr_t                         dec_ext_wr,
  input  dsg_res_wr_t                         dec_res_wr,
  output logic                                rec_valid,
  output dsg_rec_t                            rec,
  input  logic                                rec_take,
  input  logic                                rec_release,
  input  dsg_res_rd_t                         res_rd,
  output logic [RES_WORD_W-1:0]               res_data,
  output logic                                overrun_pulse
);
endmodule
