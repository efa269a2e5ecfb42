// Detector noise statistics of one engine

module dsg_det_stats
  import dsg_pkg::*;
  import dsg_det_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   init,
    input  logic                   cancel,
    input  logic                   take,
    input  logic                   last,
    input  logic                   hard,
    input  logic signed [EQ_W-1:0] sample,
    input  logic                   erased,
    input  det_level_t             level,
    input  det_coef_t              coef1,
    input  det_coef_t              coef2,
    input  det_bias_t              bias,
    input  det_var_t               var_run,
    input  det_sums_t              sums_in,
    output det_sums_t              sums
);

  // Share one model of this unit among all engines to keep Verilator builds short
  // verilator no_inline_module

  localparam int unsigned PROD_W = COEF_W + NOISE_W;
  localparam int unsigned PSUM_W = PROD_W + 1;
  localparam int unsigned RAW_W = NOISE_W + 2;
  localparam int unsigned CROSS_W = PERR_W + NOISE_W;
  localparam int unsigned DEV_W = VAR_W + 2 * STEP_FRAC - VAR_FRAC + 1;
  localparam int unsigned NOISE_LOW_W = NOISE_W / 2;
  localparam int unsigned ERR_LOW_W = PERR_W / 2;
  localparam int unsigned CROSS_PART_W = PERR_W + NOISE_W - NOISE_LOW_W;
  localparam int unsigned SQUARE_PART_W = 2 * PERR_W - ERR_LOW_W;
  localparam int unsigned LAST_STAGES = 6;

  typedef logic signed [NOISE_W-1:0] noise_t;

  logic        [              4:0] hist_q;
  logic signed [         EQ_W-1:0] smp_q         [3];
  logic        [              2:0] erased_q;
  logic                            take_q;
  logic        [  LAST_STAGES-1:0] last_q;

  logic                            noise_valid_q;
  logic        [              4:0] noise_pat_q;
  noise_t                          n0_q;
  noise_t                          n1_q;
  noise_t                          n2_q;
  logic signed [       COEF_W-1:0] coef1_q;
  logic signed [       COEF_W-1:0] coef2_q;
  logic signed [       BIAS_W-1:0] bias_q;
  logic        [        VAR_W-1:0] var_q;

  logic                            prod_valid_q;
  logic        [              4:0] prod_pat_q;
  noise_t                          prod_n0_q;
  noise_t                          prod_n1_q;
  noise_t                          prod_n2_q;
  logic signed [       PROD_W-1:0] prod1_q;
  logic signed [       PROD_W-1:0] prod2_q;
  logic signed [       BIAS_W-1:0] prod_bias_q;
  logic        [        VAR_W-1:0] prod_var_q;

  logic                            err_valid_q;
  logic        [              4:0] err_pat_q;
  noise_t                          err_n0_q;
  noise_t                          err_n1_q;
  noise_t                          err_n2_q;
  logic signed [       PERR_W-1:0] err_q;
  logic        [        VAR_W-1:0] err_var_q;

  logic                            part_valid_q;
  logic        [              4:0] part_pat_q;
  noise_t                          part_n0_q;
  logic signed [       PERR_W-1:0] part_err_q;
  logic signed [ CROSS_PART_W-1:0] cross1_low_q;
  logic signed [ CROSS_PART_W-1:0] cross1_high_q;
  logic signed [ CROSS_PART_W-1:0] cross2_low_q;
  logic signed [ CROSS_PART_W-1:0] cross2_high_q;
  logic signed [SQUARE_PART_W-1:0] square_low_q;
  logic signed [SQUARE_PART_W-1:0] square_high_q;
  logic        [        VAR_W-1:0] part_var_q;

  logic        [     PATTERNS-1:0] hit_q;
  logic        [       LEVELS-1:0] level_hit_q;
  logic        [     PATTERNS-1:0] merge_q;
  logic        [       LEVELS-1:0] level_merge_q;
  noise_t                          term_n0_q;
  logic signed [      CROSS_W-1:0] cross1_q;
  logic signed [      CROSS_W-1:0] cross2_q;
  logic signed [       PERR_W-1:0] term_err_q;
  logic signed [        DEV_W-1:0] dev_q;

  det_sums_t                       sums_q;

  // Shift in the decided bit, its sample and erasure
  always_ff @(posedge clk) begin
    hist_q   <= {hard, hist_q[4:1]};
    smp_q[0] <= sample;
    smp_q[1] <= smp_q[0];
    smp_q[2] <= smp_q[1];
    erased_q <= {erased_q[1:0], erased};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q        <= 1'b0;
      last_q        <= '0;
      noise_valid_q <= 1'b0;
      prod_valid_q  <= 1'b0;
      err_valid_q   <= 1'b0;
      part_valid_q  <= 1'b0;
      hit_q         <= '0;
      level_hit_q   <= '0;
      merge_q       <= '0;
      level_merge_q <= '0;
    end else if (cancel) begin
      take_q        <= 1'b0;
      last_q        <= '0;
      noise_valid_q <= 1'b0;
      prod_valid_q  <= 1'b0;
      err_valid_q   <= 1'b0;
      part_valid_q  <= 1'b0;
      hit_q         <= '0;
      level_hit_q   <= '0;
      merge_q       <= '0;
      level_merge_q <= '0;
    end else begin
      take_q        <= take;
      last_q        <= {last_q[LAST_STAGES-2:0], last};
      noise_valid_q <= take_q & ~(|erased_q);
      prod_valid_q  <= noise_valid_q;
      err_valid_q   <= prod_valid_q;
      part_valid_q  <= err_valid_q;
      for (int p = 0; p < int'(PATTERNS); p++) begin
        hit_q[p]   <= part_valid_q && (part_pat_q == 5'(p));
        merge_q[p] <= last_q[LAST_STAGES-1];
      end
      for (int j = 0; j < int'(LEVELS); j++) begin
        level_hit_q[j]   <= part_valid_q && (part_pat_q[4:2] == 3'(j));
        level_merge_q[j] <= last_q[LAST_STAGES-1];
      end
    end
  end

  // Form the noise of the decided pattern and look up its predictor
  always_ff @(posedge clk) begin
    noise_pat_q <= hist_q;
    n0_q        <= (noise_t'(smp_q[0]) <<< STEP_FRAC) - noise_t'($signed(level[hist_q[4:2]]));
    n1_q        <= (noise_t'(smp_q[1]) <<< STEP_FRAC) - noise_t'($signed(level[hist_q[3:1]]));
    n2_q        <= (noise_t'(smp_q[2]) <<< STEP_FRAC) - noise_t'($signed(level[hist_q[2:0]]));
    coef1_q     <= coef1[hist_q];
    coef2_q     <= coef2[hist_q];
    bias_q      <= bias[hist_q];
    var_q       <= var_run[hist_q];
  end

  // Multiply past noise by the predictor
  always_ff @(posedge clk) begin
    prod_pat_q  <= noise_pat_q;
    prod_n0_q   <= n0_q;
    prod_n1_q   <= n1_q;
    prod_n2_q   <= n2_q;
    prod1_q     <= PROD_W'(coef1_q * n1_q);
    prod2_q     <= PROD_W'(coef2_q * n2_q);
    prod_bias_q <= bias_q;
    prod_var_q  <= var_q;
  end

  // Round, remove the bias and clip the prediction error
  always_ff @(posedge clk) begin
    logic signed [PSUM_W-1:0] psum;
    logic signed [ RAW_W-1:0] raw;
    psum = PSUM_W'(prod1_q) + PSUM_W'(prod2_q) + PSUM_W'(1 << (COEF_FRAC - 1));
    raw  = RAW_W'(prod_n0_q) - RAW_W'(prod_bias_q) - RAW_W'(psum >>> COEF_FRAC);
    if (raw > RAW_W'(PERR_MAX)) begin
      err_q <= PERR_W'(PERR_MAX);
    end else if (raw < -RAW_W'(PERR_MAX)) begin
      err_q <= PERR_W'(-PERR_MAX);
    end else begin
      err_q <= PERR_W'(raw);
    end
    err_pat_q <= prod_pat_q;
    err_n0_q  <= prod_n0_q;
    err_n1_q  <= prod_n1_q;
    err_n2_q  <= prod_n2_q;
    err_var_q <= prod_var_q;
  end

  // Multiply the error by the low and high parts of past noise and of itself
  always_ff @(posedge clk) begin
    part_pat_q    <= err_pat_q;
    part_n0_q     <= err_n0_q;
    part_err_q    <= err_q;
    cross1_low_q  <= CROSS_PART_W'(err_q * $signed({1'b0, err_n1_q[NOISE_LOW_W-1:0]}));
    cross1_high_q <= CROSS_PART_W'(err_q * $signed(err_n1_q[NOISE_W-1:NOISE_LOW_W]));
    cross2_low_q  <= CROSS_PART_W'(err_q * $signed({1'b0, err_n2_q[NOISE_LOW_W-1:0]}));
    cross2_high_q <= CROSS_PART_W'(err_q * $signed(err_n2_q[NOISE_W-1:NOISE_LOW_W]));
    square_low_q  <= SQUARE_PART_W'(err_q * $signed({1'b0, err_q[ERR_LOW_W-1:0]}));
    square_high_q <= SQUARE_PART_W'(err_q * $signed(err_q[PERR_W-1:ERR_LOW_W]));
    part_var_q    <= err_var_q;
  end

  // Add the parts, correlating the error with past noise and measuring its power
  always_ff @(posedge clk) begin
    term_n0_q <= part_n0_q;
    term_err_q <= part_err_q;
    cross1_q <= (CROSS_W'(cross1_high_q) <<< NOISE_LOW_W) + CROSS_W'(cross1_low_q);
    cross2_q <= (CROSS_W'(cross2_high_q) <<< NOISE_LOW_W) + CROSS_W'(cross2_low_q);
    dev_q      <= (DEV_W'(square_high_q) <<< ERR_LOW_W) + DEV_W'(square_low_q)
                  - DEV_W'({part_var_q, (2 * STEP_FRAC - VAR_FRAC)'(0)});
  end

  // Add a term to a split sum, or merge the sum of the engine before
  function automatic det_wide_sum_t add_wide(input det_wide_sum_t sum, input det_wide_sum_t other,
                                             input logic merge, input logic hit,
                                             input logic signed [WIDE_LOW_W-1:0] value);
    localparam int unsigned HIGH_W = SUM_WIDE_W - WIDE_LOW_W;
    det_wide_sum_t                next;
    logic          [WIDE_LOW_W:0] low_sum;
    logic signed   [  HIGH_W-1:0] pending;
    logic signed   [  HIGH_W-1:0] other_pending;
    pending = HIGH_W'($signed(sum.carry));
    other_pending = HIGH_W'($signed(other.carry));
    if (merge) begin
      low_sum = {1'b0, sum.low} + {1'b0, other.low};
      next.high = sum.high + other.high + pending + other_pending;
      next.carry = {1'b0, low_sum[WIDE_LOW_W]};
    end else if (hit) begin
      low_sum = {1'b0, sum.low} + {1'b0, value};
      next.high = sum.high + pending;
      next.carry = {1'b0, low_sum[WIDE_LOW_W]} - {1'b0, value[WIDE_LOW_W-1]};
    end else begin
      low_sum = {1'b0, sum.low};
      next.high = sum.high + pending;
      next.carry = '0;
    end
    next.low = low_sum[WIDE_LOW_W-1:0];
    return next;
  endfunction

  // Sum over the segment, then add the sums of the engine before
  always_ff @(posedge clk) begin
    if (init) begin
      sums_q <= '0;
    end else begin
      // Add the merged and the counted level before selecting
      // The merge select drives every sum of the engine, so its buffer tree is
      // kept off the carry chain of the level sums.
      for (int j = 0; j < int'(LEVELS); j++) begin
        logic signed [SUM_LEVEL_W-1:0] merged;
        logic signed [SUM_LEVEL_W-1:0] counted;
        merged  = sums_q.level[j] + sums_in.level[j];
        counted = sums_q.level[j];
        if (level_hit_q[j]) begin
          counted = sums_q.level[j] + SUM_LEVEL_W'(term_n0_q);
        end
        sums_q.level[j] <= level_merge_q[j] ? merged : counted;
      end
      for (int p = 0; p < int'(PATTERNS); p++) begin
        logic signed [SUM_ERR_W-1:0] add_err;
        add_err = '0;
        if (merge_q[p]) begin
          add_err = sums_in.err[p];
        end else if (hit_q[p]) begin
          add_err = SUM_ERR_W'(term_err_q);
        end
        sums_q.err[p] <= sums_q.err[p] + add_err;
        sums_q.prod1[p] <= add_wide(
            sums_q.prod1[p], sums_in.prod1[p], merge_q[p], hit_q[p], WIDE_LOW_W'(cross1_q)
        );
        sums_q.prod2[p] <= add_wide(
            sums_q.prod2[p], sums_in.prod2[p], merge_q[p], hit_q[p], WIDE_LOW_W'(cross2_q)
        );
        sums_q.variance[p] <= add_wide(
            sums_q.variance[p], sums_in.variance[p], merge_q[p], hit_q[p], WIDE_LOW_W'(dev_q)
        );
      end
    end
  end

  assign sums = sums_q;

`ifndef SYNTHESIS
  // Shadow of the erased bits down to the sum stage
  logic [3:0] erased_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erased_line <= '0;
    end else begin
      erased_line <= {erased_line[2:0], take_q && (|erased_q)};
    end
  end

  // No sum takes a bit whose noise terms involve an erased sample
  assert_sum_unerased :
  assert property (@(posedge clk) disable iff (!rst_n) erased_line[3] |-> !part_valid_q);

  merge_after_sums :
  assert property (@(posedge clk) disable iff (!rst_n) (|merge_q) |-> (hit_q == '0));
`endif

endmodule
