// Detector running set, slot copies and pass set

module dsg_det_set
  import dsg_pkg::*;
  import dsg_det_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  logic      [SLOT_IDX_W-1:0] slot,
    input  dsg_desc_t                  desc,
    input  det_sums_t                  sums,
    input  logic                       shift,
    input  logic                       add,
    input  logic                       normalize,
    input  logic                       apply,
    output det_pass_t                  pass,
    output det_var_t                   var_run,
    output logic                       gather
);

  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned LEVEL_SUM_SHIFT = STEP_FRAC;
  localparam int unsigned PROD_SUM_SHIFT = 2 * STEP_FRAC;
  localparam int unsigned ERR_SUM_SHIFT = STEP_FRAC;
  localparam int unsigned VAR_SUM_SHIFT = 2 * STEP_FRAC - VAR_FRAC;

  logic                             first_q;
  logic            [SLOT_IDX_W-1:0] slot_q;
  // The sequence number, zone, iteration limits and sync tail are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  dsg_desc_t                        desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             load_q;
  logic                             copy_q;

  logic                             loaded_q;
  logic                             reload;

  det_run_t                         run_q;
  det_run_t                         seed;
  det_pass_t                        run_pass;
  det_pass_t                        copy_mem_q   [SLOTS];
  det_pass_t                        source;
  det_pass_t                        masked;
  det_pass_t                        pass_q;

  det_level_run_t                   next_level;
  det_coef_run_t                    next_coef1;
  det_coef_run_t                    next_coef2;
  det_bias_run_t                    next_offset;
  det_var_t                         next_var;
  det_level_run_t                   upd_level_q;
  det_coef_run_t                    upd_coef1_q;
  det_coef_run_t                    upd_coef2_q;
  det_bias_run_t                    upd_offset_q;
  det_var_t                         upd_var_q;
  det_steps_t                       step_q;
  det_norm_t                        seed_norm_q;
  det_norm_array_t                  norm_q;

  // Hold the descriptor of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b0;
      seed_norm_q <= '0;
      slot_q <= '0;
      desc_q <= '0;
      load_q <= 1'b0;
      copy_q <= 1'b0;
    end else begin
      load_q <= start;
      copy_q <= load_q;
      if (start) begin
        seed_norm_q <= normalize_variance(
            (desc.det_var_init < DET_VAR_W'(VAR_MIN)) ? VAR_W'(VAR_MIN) : VAR_W'(desc.det_var_init)
        );
        first_q <= (desc.global_iter == '0);
        slot_q <= slot;
        desc_q <= desc;
      end
    end
  end

  // A fallback sector was read by one reader of a two-reader zone, so its sums are not gathered
  assign gather = first_q & (desc_q.det_np_enable | desc_q.det_level_adapt) & ~desc_q.no_sums;

  // Seed the running set from the zone
  always_comb begin
    logic [VAR_W-1:0] var_seed;
    var_seed = (desc_q.det_var_init < DET_VAR_W'(VAR_MIN)) ? VAR_W'(VAR_MIN) :
        VAR_W'(desc_q.det_var_init);
    for (int j = 0; j < int'(LEVELS); j++) begin
      logic signed [EQ_W-1:0] start_level;
      start_level = desc_q.det_level_adapt ? $signed(desc_q.det_level[j]) :
          target_level(desc_q.target_g0, desc_q.target_g1, desc_q.target_g2, 3'(j));
      seed.level[j] = {start_level, LEVEL_FRAC'(0)};
    end
    for (int p = 0; p < int'(PATTERNS); p++) begin
      seed.coef1[p]  = '0;
      seed.coef2[p]  = '0;
      seed.offset[p] = '0;
      seed.variance[p]    = var_seed;
      seed.ivar[p]   = inverse_variance(seed_norm_q.lead, seed_norm_q.frac, desc_q.det_llr_scale);
      seed.logvar[p] = log_variance(seed_norm_q.ln, desc_q.det_llr_scale);
    end
  end

  // Reload on a marked first pass, and on the first one after reset
  assign reload = first_q && (desc_q.reload || !loaded_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (load_q && reload) begin
      loaded_q <= 1'b1;
    end
  end

  // Register the engines' sums, so that the shift starts from a flop of this unit. The finish
  // sequence gives the sums a clock here before the shift.
  det_sums_t sums_q;

  always_ff @(posedge clk) begin
    sums_q <= sums;
  end

  // Shift the sums into steps and limit them
  // The fixed part of each shift is taken first. It brings the sums back to
  // whole sample steps (sixteenths of a square step for the variance), so the
  // barrel shifter sees only the zone's field.
  // A step beyond the limit moves every value to its own limit, so the limit
  // changes no result and keeps the adders of the update short.
  always_ff @(posedge clk) begin
    if (shift) begin
      for (int j = 0; j < int'(LEVELS); j++) begin
        logic signed [SUM_WIDE_W-1:0] level_sum;
        level_sum = SUM_WIDE_W'($signed(sums_q.level[j])) >>> LEVEL_SUM_SHIFT;
        step_q.level[j] <= limit_step(level_sum >>> desc_q.det_mu_level);
      end
      for (int p = 0; p < int'(PATTERNS); p++) begin
        logic signed [SUM_WIDE_W-1:0] prod1_sum;
        logic signed [SUM_WIDE_W-1:0] prod2_sum;
        logic signed [SUM_WIDE_W-1:0] err_sum;
        logic signed [SUM_WIDE_W-1:0] var_sum;
        prod1_sum = $signed(wide_sum_value(sums_q.prod1[p])) >>> PROD_SUM_SHIFT;
        prod2_sum = $signed(wide_sum_value(sums_q.prod2[p])) >>> PROD_SUM_SHIFT;
        err_sum   = SUM_WIDE_W'($signed(sums_q.err[p])) >>> ERR_SUM_SHIFT;
        var_sum   = $signed(wide_sum_value(sums_q.variance[p])) >>> VAR_SUM_SHIFT;
        step_q.prod1[p] <= limit_step(prod1_sum >>> desc_q.det_mu_coef);
        step_q.prod2[p] <= limit_step(prod2_sum >>> desc_q.det_mu_coef);
        step_q.err[p] <= limit_step(err_sum >>> desc_q.det_mu_coef);
        step_q.variance[p] <= limit_step(var_sum >>> desc_q.det_mu_var);
      end
    end
  end

  // Form the new running values ahead of the write
  dsg_det_update u_update (
      .level_run (run_q.level),
      .coef1_run (run_q.coef1),
      .coef2_run (run_q.coef2),
      .offset_run(run_q.offset),
      .var_run   (run_q.variance),
      .sums      (step_q),
      .level     (next_level),
      .coef1     (next_coef1),
      .coef2     (next_coef2),
      .offset    (next_offset),
      .var_next  (next_var)
  );

  always_ff @(posedge clk) begin
    if (add) begin
      upd_level_q  <= next_level;
      upd_coef1_q  <= next_coef1;
      upd_coef2_q  <= next_coef2;
      upd_offset_q <= next_offset;
      upd_var_q    <= next_var;
    end
  end

  // Normalize the new variances
  always_ff @(posedge clk) begin
    if (normalize) begin
      for (int p = 0; p < int'(PATTERNS); p++) begin
        norm_q[p] <= normalize_variance(upd_var_q[p]);
      end
    end
  end

  // Reload the running set, or apply the pass statistics
  always_ff @(posedge clk) begin
    if (load_q && reload) begin
      run_q <= seed;
    end else if (apply && gather) begin
      if (desc_q.det_level_adapt) begin
        run_q.level <= upd_level_q;
      end
      if (desc_q.det_np_enable) begin
        run_q.coef1  <= upd_coef1_q;
        run_q.coef2  <= upd_coef2_q;
        run_q.offset <= upd_offset_q;
        run_q.variance    <= upd_var_q;
        for (int p = 0; p < int'(PATTERNS); p++) begin
          run_q.ivar[p]   <= inverse_variance(norm_q[p].lead, norm_q[p].frac, desc_q.det_llr_scale);
          run_q.logvar[p] <= log_variance(norm_q[p].ln, desc_q.det_llr_scale);
        end
      end
    end
  end

  // Round the running set to the pass set
  always_comb begin
    for (int j = 0; j < int'(LEVELS); j++) begin
      run_pass.level[j] =
          LEVEL_W'(round_run(RUN_W'($signed(run_q.level[j])), LEVEL_FRAC - STEP_FRAC, LEVEL_W));
    end
    for (int p = 0; p < int'(PATTERNS); p++) begin
      run_pass.coef1[p]  = COEF_W'(round_run(run_q.coef1[p], COEF_RUN_FRAC, COEF_W));
      run_pass.coef2[p]  = COEF_W'(round_run(run_q.coef2[p], COEF_RUN_FRAC, COEF_W));
      run_pass.bias[p]   = BIAS_W'(round_run(run_q.offset[p], BIAS_RUN_FRAC - STEP_FRAC, BIAS_W));
      run_pass.ivar[p]   = run_q.ivar[p];
      run_pass.logvar[p] = run_q.logvar[p];
    end
  end

  // Take the set of a later pass from its slot's copy
  always_comb begin
    source = run_pass;
    if (!first_q) begin
      source = '0;
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (slot_q == SLOT_IDX_W'(s)) begin
          source = copy_mem_q[s];
        end
      end
    end
  end

  // Replace what the zone does not adapt by the fixed values
  always_comb begin
    for (int j = 0; j < int'(LEVELS); j++) begin
      if (desc_q.det_level_adapt) begin
        masked.level[j] = source.level[j];
      end else begin
        masked.level[j] = {
          target_level(desc_q.target_g0, desc_q.target_g1, desc_q.target_g2, 3'(j)), STEP_FRAC'(0)
        };
      end
    end
    for (int p = 0; p < int'(PATTERNS); p++) begin
      if (desc_q.det_np_enable) begin
        masked.coef1[p]  = source.coef1[p];
        masked.coef2[p]  = source.coef2[p];
        masked.bias[p]   = source.bias[p];
        masked.ivar[p]   = source.ivar[p];
        masked.logvar[p] = source.logvar[p];
      end else begin
        masked.coef1[p]  = '0;
        masked.coef2[p]  = '0;
        masked.bias[p]   = '0;
        masked.ivar[p]   = IVAR_W'(IVAR_UNIT);
        masked.logvar[p] = '0;
      end
    end
  end

  // Keep each slot's set for its later passes
  for (genvar s = 0; s < SLOTS; s++) begin : g_copy
    always_ff @(posedge clk) begin
      if (copy_q && first_q && slot_q == SLOT_IDX_W'(s)) begin
        copy_mem_q[s] <= run_pass;
      end
    end
  end

  // Hold the pass set for the engines
  always_ff @(posedge clk) begin
    if (copy_q) begin
      pass_q <= masked;
    end
  end

  assign pass    = pass_q;
  assign var_run = run_q.variance;

`ifndef SYNTHESIS
  slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) copy_q |-> 32'(slot_q) < SLOTS);
  apply_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n) apply |-> !load_q && !copy_q);
`endif

endmodule
