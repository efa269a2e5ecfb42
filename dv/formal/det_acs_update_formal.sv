// Saturation of the detector running-set update

module det_acs_update_formal
  import dsg_pkg::*;
  import dsg_det_pkg::*;
(
    input det_level_run_t level_run,
    input det_coef_run_t  coef1_run,
    input det_coef_run_t  coef2_run,
    input det_bias_run_t  offset_run,
    input det_var_t       var_run,
    input det_steps_t     steps
);

  typedef logic signed [63:0] wide_t;

  det_level_run_t level;
  det_coef_run_t  coef1;
  det_coef_run_t  coef2;
  det_bias_run_t  offset;
  det_var_t       var_next;

  // Leave the running values and steps free
  dsg_det_update u_update (
      .level_run (level_run),
      .coef1_run (coef1_run),
      .coef2_run (coef2_run),
      .offset_run(offset_run),
      .var_run   (var_run),
      .sums      (steps),
      .level     (level),
      .coef1     (coef1),
      .coef2     (coef2),
      .offset    (offset),
      .var_next  (var_next)
  );

  // Clip a wide sum to its limits
  function automatic wide_t clip(input wide_t value, input wide_t low, input wide_t high);
    return (value > high) ? high : ((value < low) ? low : value);
  endfunction

  // Every running value takes the exact sum or the limit on its side
  always_comb begin
    for (int j = 0; j < int'(LEVELS); j++) begin
      assert (wide_t'($signed(level[j])) == clip(
              wide_t'($signed(level_run[j])) + wide_t'($signed(steps.level[j])), -16384, 16383));
    end
    for (int p = 0; p < int'(PATTERNS); p++) begin
      assert (wide_t'($signed(
          coef1[p]
      )) == clip(
          wide_t'($signed(coef1_run[p])) + wide_t'($signed(steps.prod1[p])), -32768, 32767
      ));
      assert (wide_t'($signed(
          coef2[p]
      )) == clip(
          wide_t'($signed(coef2_run[p])) + wide_t'($signed(steps.prod2[p])), -32768, 32767
      ));
      assert (wide_t'($signed(
          offset[p]
      )) == clip(
          wide_t'($signed(offset_run[p])) + wide_t'($signed(steps.err[p])), -32768, 32767
      ));
      assert (wide_t'(var_next[p]) == clip(
          wide_t'(var_run[p]) + wide_t'($signed(steps.variance[p])), 16, 65535
      ));
    end
  end

endmodule
