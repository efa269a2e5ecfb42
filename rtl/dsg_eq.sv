// Adaptive FIR equalizer and slicer

module dsg_eq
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
  input  logic                                dfe_valid,
  input  logic [CFG.lanes-1:0][SMP_W-1:0]     dfe_sample,
  input  logic [CFG.lanes-1:0]                dfe_erasure,
  input  logic [CFG.lanes-1:0]                ref_valid,
  input  logic [CFG.lanes-1:0][EQ_W-1:0]      ref_level,
  output logic                                eq_valid,
  output logic [CFG.lanes-1:0][EQ_W-1:0]      eq_sample,
  output logic [CFG.lanes-1:0][EQ_W-1:0]      eq_level,
  output logic [CFG.lanes-1:0][ERR_W-1:0]     eq_err,
  output logic [CFG.lanes-1:0]                eq_erasure
);
endmodule
