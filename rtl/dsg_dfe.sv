// Offset, asymmetry and asperity front end

module dsg_dfe
  import dsg_pkg::*;
#(
  parameter dsg_cfg_t CFG = DSG_LARGE
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  dsg_set_t                            set,
  input  logic                                set_load,
  input  dsg_loop_ctl_t                       loop_ctl,
  input  logic                                adc_valid,
  input  logic [CFG.lanes-1:0][ADC_W-1:0]     adc_sample,
  input  logic                                eq_valid,
  input  logic [CFG.lanes-1:0][ERR_W-1:0]     eq_err,
  output logic                                dfe_valid,
  output logic [CFG.lanes-1:0][SMP_W-1:0]     dfe_sample,
  output logic [CFG.lanes-1:0]                dfe_erasure,
  output logic [POLE_W-1:0]                   fe_pole,
  output logic                                ta_active
);
endmodule
