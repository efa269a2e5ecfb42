// Detector branch metrics

module dsg_det_bmu
  import dsg_pkg::*;
  import dsg_det_pkg::*;
(
    input  logic                    clk,
    input  logic                    first,
    input  logic signed [ EQ_W-1:0] sample,
    input  logic                    erased,
    input  logic signed [LLR_W-1:0] prior,
    input  logic                    post,
    input  logic                    post_bit,
    input  det_level_t              level,
    input  det_coef_t               coef1,
    input  det_coef_t               coef2,
    input  det_bias_t               bias,
    input  det_ivar_t               ivar,
    input  det_logvar_t             logvar,
    output det_bm_t                 bm
);

  // Share one model of this unit among all engines to keep Verilator builds short
  // verilator no_inline_module

  localparam int unsigned PROD_W = COEF_W + NOISE_W;
  localparam int unsigned PSUM_W = PROD_W + 1;
  localparam int unsigned RAW_W = NOISE_W + 2;
  localparam int unsigned SQ_W = 2 * (PERR_W - 1);
  localparam int unsigned TERM_W = SQ_W + IVAR_W;
  localparam int unsigned IVAR_LOW_W = IVAR_W / 2;
  localparam int unsigned PART_W = SQ_W + IVAR_W - IVAR_LOW_W;
  localparam int unsigned TOTAL_W = TERM_W + 2;
  localparam int unsigned TAG_STAGES = 6;

  typedef logic signed [NOISE_W-1:0] noise_t;

  typedef struct packed {
    logic                    erased;
    logic signed [LLR_W-1:0] prior;
    logic                    post;
    logic                    post_bit;
  } tag_t;

  noise_t                             noise0_q     [    LEVELS];
  noise_t                             masked0_q    [    LEVELS];
  noise_t                             noise1_q     [    LEVELS];
  noise_t                             noise2_q     [    LEVELS];
  noise_t                             noise0_d_q   [    LEVELS];
  logic signed [          PROD_W-1:0] prod1_q      [  PATTERNS];
  logic signed [          PROD_W-1:0] prod2_q      [  PATTERNS];
  logic signed [PSUM_W-COEF_FRAC-1:0] pred_q       [  PATTERNS];
  logic signed [           RAW_W-1:0] base_q       [  PATTERNS];
  logic signed [          PERR_W-1:0] perr_q       [  PATTERNS];
  logic        [            SQ_W-1:0] square_q     [  PATTERNS];
  logic        [          PART_W-1:0] weight_low_q [  PATTERNS];
  logic        [          PART_W-1:0] weight_high_q[  PATTERNS];
  tag_t                               tag_q        [TAG_STAGES];

  // Form noise samples for every level
  always_ff @(posedge clk) begin
    for (int j = 0; j < LEVELS; j++) begin
      noise0_q[j]  <= (noise_t'(sample) <<< STEP_FRAC) - noise_t'($signed(level[j]));
      masked0_q[j] <= erased ? '0 : (noise_t'(sample) <<< STEP_FRAC) - noise_t'($signed(level[j]));
      noise1_q[j]  <= first ? '0 : masked0_q[j];
      noise2_q[j]  <= first ? '0 : noise1_q[j];
    end
    tag_q[0] <= '{erased: erased, prior: prior, post: post, post_bit: post_bit};
    for (int s = 1; s < TAG_STAGES; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  // Multiply past noise by the predictor
  always_ff @(posedge clk) begin
    noise0_d_q <= noise0_q;
    for (int p = 0; p < PATTERNS; p++) begin
      prod1_q[p] <= PROD_W'($signed(coef1[p]) * noise1_q[p[3:1]]);
      prod2_q[p] <= PROD_W'($signed(coef2[p]) * noise2_q[p[2:0]]);
    end
  end

  // Round the prediction and remove the bias
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATTERNS; p++) begin
      logic signed [PSUM_W-1:0] psum;
      psum = PSUM_W'(prod1_q[p]) + PSUM_W'(prod2_q[p]) + PSUM_W'(1 << (COEF_FRAC - 1));
      pred_q[p] <= (PSUM_W - COEF_FRAC)'(psum >>> COEF_FRAC);
      base_q[p] <= RAW_W'(noise0_d_q[p[4:2]]) - RAW_W'($signed(bias[p]));
    end
  end

  // Clip the prediction error
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATTERNS; p++) begin
      logic signed [RAW_W-1:0] raw;
      raw = base_q[p] - RAW_W'(pred_q[p]);
      if (raw > RAW_W'(PERR_MAX)) begin
        perr_q[p] <= PERR_W'(PERR_MAX);
      end else if (raw < -RAW_W'(PERR_MAX)) begin
        perr_q[p] <= PERR_W'(-PERR_MAX);
      end else begin
        perr_q[p] <= PERR_W'(raw);
      end
    end
  end

  // Square the error
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATTERNS; p++) begin
      square_q[p] <= SQ_W'(perr_q[p] * perr_q[p]);
    end
  end

  // Weight by the low and high parts of the inverse variance
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATTERNS; p++) begin
      weight_low_q[p]  <= PART_W'(square_q[p]) * PART_W'(ivar[p][IVAR_LOW_W-1:0]);
      weight_high_q[p] <= PART_W'(square_q[p]) * PART_W'(ivar[p][IVAR_W-1:IVAR_LOW_W]);
    end
  end

  // Add both parts and the variance and prior terms at the scale of the product, so that
  // the shift after the one sum floors the weighted square alone
  always_ff @(posedge clk) begin
    for (int p = 0; p < PATTERNS; p++) begin
      logic [TOTAL_W-1:0] sample_term;
      logic [TOTAL_W-1:0] prior_term;
      logic [BM_W:0] total;
      sample_term = tag_q[TAG_STAGES-1].erased ? '0 :
          (TOTAL_W'(weight_high_q[p]) << IVAR_LOW_W) + TOTAL_W'(weight_low_q[p])
          + (TOTAL_W'(logvar[p]) << TERM_SHIFT);
      if (p[4]) begin
        prior_term = (tag_q[TAG_STAGES-1].prior > 0) ?
            TOTAL_W'(tag_q[TAG_STAGES-1].prior) << (METRIC_FRAC + TERM_SHIFT) : '0;
      end else begin
        prior_term = (tag_q[TAG_STAGES-1].prior < 0) ?
            TOTAL_W'(-(LLR_W + 1)'(tag_q[TAG_STAGES-1].prior)) << (METRIC_FRAC + TERM_SHIFT) : '0;
      end
      total = (BM_W + 1)'((sample_term + prior_term) >> TERM_SHIFT);
      if (tag_q[TAG_STAGES-1].post && (p[4] != tag_q[TAG_STAGES-1].post_bit)) begin
        bm[p] <= BM_W'(BM_MAX);
      end else if (total > (BM_W + 1)'(BM_MAX)) begin
        bm[p] <= BM_W'(BM_MAX);
      end else begin
        bm[p] <= BM_W'(total);
      end
    end
  end

endmodule
