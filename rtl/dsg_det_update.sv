// Detector running-set update

module dsg_det_update
  import dsg_pkg::*;
  import dsg_det_pkg::*;
(
    input  det_level_run_t level_run,
    input  det_coef_run_t  coef1_run,
    input  det_coef_run_t  coef2_run,
    input  det_bias_run_t  offset_run,
    input  det_var_t       var_run,
    input  det_steps_t     sums,
    output det_level_run_t level,
    output det_coef_run_t  coef1,
    output det_coef_run_t  coef2,
    output det_bias_run_t  offset,
    output det_var_t       var_next
);

  localparam int unsigned LEVEL_SUM_W = RUN_STEP_W + 1;
  localparam int unsigned COEF_SUM_W = RUN_STEP_W + 1;
  localparam int unsigned OFFSET_SUM_W = RUN_STEP_W + 1;
  localparam int unsigned VAR_SUM_W = RUN_STEP_W + 1;

  localparam logic signed [LEVEL_SUM_W-1:0] LEVEL_HIGH = (1 <<< (LEVEL_RUN_W - 1)) - 1;
  localparam logic signed [LEVEL_SUM_W-1:0] LEVEL_LOW = -(1 <<< (LEVEL_RUN_W - 1));
  localparam logic signed [COEF_SUM_W-1:0] COEF_HIGH = (1 <<< (COEF_RUN_W - 1)) - 1;
  localparam logic signed [COEF_SUM_W-1:0] COEF_LOW = -(1 <<< (COEF_RUN_W - 1));
  localparam logic signed [OFFSET_SUM_W-1:0] OFFSET_HIGH = (1 <<< (BIAS_RUN_W - 1)) - 1;
  localparam logic signed [OFFSET_SUM_W-1:0] OFFSET_LOW = -(1 <<< (BIAS_RUN_W - 1));
  localparam logic signed [VAR_SUM_W-1:0] VAR_HIGH = (1 <<< VAR_W) - 1;
  localparam logic signed [VAR_SUM_W-1:0] VAR_LOW = VAR_SUM_W'(VAR_MIN);

  // Add the level steps and saturate
  always_comb begin
    for (int j = 0; j < int'(LEVELS); j++) begin
      logic signed [LEVEL_SUM_W-1:0] total;
      total = LEVEL_SUM_W'($signed(level_run[j])) + LEVEL_SUM_W'($signed(sums.level[j]));
      if (total > LEVEL_HIGH) begin
        level[j] = LEVEL_RUN_W'(LEVEL_HIGH);
      end else if (total < LEVEL_LOW) begin
        level[j] = LEVEL_RUN_W'(LEVEL_LOW);
      end else begin
        level[j] = LEVEL_RUN_W'(total);
      end
    end
  end

  // Add the predictor steps and saturate
  always_comb begin
    for (int p = 0; p < int'(PATTERNS); p++) begin
      logic signed [  COEF_SUM_W-1:0] total1;
      logic signed [  COEF_SUM_W-1:0] total2;
      logic signed [OFFSET_SUM_W-1:0] total_offset;
      total1 = COEF_SUM_W'($signed(coef1_run[p])) + COEF_SUM_W'($signed(sums.prod1[p]));
      total2 = COEF_SUM_W'($signed(coef2_run[p])) + COEF_SUM_W'($signed(sums.prod2[p]));
      total_offset = OFFSET_SUM_W'($signed(offset_run[p])) + OFFSET_SUM_W'($signed(sums.err[p]));
      if (total1 > COEF_HIGH) begin
        coef1[p] = COEF_RUN_W'(COEF_HIGH);
      end else if (total1 < COEF_LOW) begin
        coef1[p] = COEF_RUN_W'(COEF_LOW);
      end else begin
        coef1[p] = COEF_RUN_W'(total1);
      end
      if (total2 > COEF_HIGH) begin
        coef2[p] = COEF_RUN_W'(COEF_HIGH);
      end else if (total2 < COEF_LOW) begin
        coef2[p] = COEF_RUN_W'(COEF_LOW);
      end else begin
        coef2[p] = COEF_RUN_W'(total2);
      end
      if (total_offset > OFFSET_HIGH) begin
        offset[p] = BIAS_RUN_W'(OFFSET_HIGH);
      end else if (total_offset < OFFSET_LOW) begin
        offset[p] = BIAS_RUN_W'(OFFSET_LOW);
      end else begin
        offset[p] = BIAS_RUN_W'(total_offset);
      end
    end
  end

  // Add the variance steps and keep the variance in range
  always_comb begin
    for (int p = 0; p < int'(PATTERNS); p++) begin
      logic signed [VAR_SUM_W-1:0] total;
      total = VAR_SUM_W'({1'b0, var_run[p]}) + VAR_SUM_W'($signed(sums.variance[p]));
      if (total > VAR_HIGH) begin
        var_next[p] = VAR_W'(VAR_HIGH);
      end else if (total < VAR_LOW) begin
        var_next[p] = VAR_W'(VAR_LOW);
      end else begin
        var_next[p] = VAR_W'(total);
      end
    end
  end

endmodule
