// Gain loop

module dsg_agc
  import dsg_pkg::*;
#(
  parameter dsg_cfg_t CFG = DSG_LARGE
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  dsg_set_t                            set,
  input  logic                                set_load,
  input  dsg_loop_ctl_t                       loop_ctl,
  input  logic                                ta_active,
  input  dsg_corr_t                           corr,
  input  logic                                eq_valid,
  input  logic [CFG.lanes-1:0][EQ_W-1:0]      eq_level,
  input  logic [CFG.lanes-1:0][ERR_W-1:0]     eq_err,
  output logic [GAIN_W-1:0]                   fe_gain
);
endmodule
