// Read-gate sequencer and sync search

module dsg_acq
  import dsg_pkg::*;
#(
  parameter dsg_cfg_t CFG = DSG_LARGE,
  parameter type cap_req_t = dsg_cap_req_t,
  parameter type cap_rsp_t = dsg_cap_rsp_t
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  dsg_set_t                            set,
  input  logic                                read_gate,
  input  logic                                write_gate,
  input  logic                                zone_busy,
  input  dsg_corr_t                           corr,
  input  logic                                eq_valid,
  input  logic [CFG.lanes-1:0][EQ_W-1:0]      eq_sample,
  input  logic [CFG.lanes-1:0][EQ_W-1:0]      eq_level,
  input  logic [CFG.lanes-1:0][ERR_W-1:0]     eq_err,
  input  logic [CFG.lanes-1:0]                eq_erasure,
  output dsg_loop_ctl_t                       loop_ctl,
  output logic [CFG.lanes-1:0]                ref_valid,
  output logic [CFG.lanes-1:0][EQ_W-1:0]      ref_level,
  output cap_req_t                            cap_req,
  output logic [CFG.lanes-1:0][EQ_W:0]        cap_sample,
  input  cap_rsp_t                            cap_rsp,
  output logic                                idle
);
endmodule
