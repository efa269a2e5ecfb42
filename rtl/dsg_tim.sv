// Timing recovery

module dsg_tim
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
  input  logic                                adc_valid,
  input  logic [CFG.lanes-1:0][ADC_W-1:0]     adc_sample,
  input  logic                                eq_valid,
  input  logic [CFG.lanes-1:0][EQ_W-1:0]      eq_sample,
  input  logic [CFG.lanes-1:0][EQ_W-1:0]      eq_level,
  input  logic [CFG.lanes-1:0][ERR_W-1:0]     eq_err,
  output dsg_corr_t                           corr,
  output logic [PHASE_W-1:0]                  fe_phase
);
endmodule
