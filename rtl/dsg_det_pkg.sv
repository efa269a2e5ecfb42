// Detector constants

package dsg_det_pkg;

  import dsg_pkg::*;

  // Trellis shape
  localparam int unsigned STATES = 16;
  localparam int unsigned PATTERNS = 32;
  localparam int unsigned LEVELS = 8;
  localparam int unsigned DEPTH = WARMUP - 3;

  // Metric widths
  localparam int unsigned PM_W = 18;
  localparam int unsigned BM_W = 14;
  localparam int unsigned REL_W = 6;
  localparam int unsigned BM_MAX = (1 << BM_W) - 1;
  localparam int unsigned REL_MAX = (1 << REL_W) - 1;
  localparam int unsigned PM_START = 16384;
  localparam int signed LLR_MAX = (1 << (LLR_W - 1)) - 1;

  // Pass-set tables
  // Levels, biases, noise and prediction errors are in units of 1/8 sample step.
  localparam int unsigned STEP_FRAC = 3;
  localparam int unsigned LEVEL_W = EQ_W + STEP_FRAC;
  localparam int unsigned NOISE_W = LEVEL_W + 1;
  localparam int unsigned PERR_W = 9;
  localparam int signed PERR_MAX = (1 << (PERR_W - 1)) - 1;
  localparam int unsigned COEF_W = 6;
  localparam int unsigned COEF_FRAC = 5;
  localparam int unsigned BIAS_W = 11;
  localparam int unsigned IVAR_W = 12;
  localparam int unsigned IVAR_UNIT = 256;
  localparam int unsigned LOGVAR_W = 7;

  // Branch metrics are in units of 1/8 LLR step
  localparam int unsigned METRIC_FRAC = 3;
  localparam int unsigned TERM_SHIFT = 15;

  typedef logic [PATTERNS-1:0][COEF_W-1:0] det_coef_t;
  typedef logic [PATTERNS-1:0][BIAS_W-1:0] det_bias_t;
  typedef logic [PATTERNS-1:0][IVAR_W-1:0] det_ivar_t;
  typedef logic [PATTERNS-1:0][LOGVAR_W-1:0] det_logvar_t;
  typedef logic [LEVELS-1:0][LEVEL_W-1:0] det_level_t;
  typedef logic [PATTERNS-1:0][BM_W-1:0] det_bm_t;

  typedef struct packed {
    det_level_t  level;
    det_coef_t   coef1;
    det_coef_t   coef2;
    det_bias_t   bias;
    det_ivar_t   ivar;
    det_logvar_t logvar;
  } det_pass_t;

  // Running-set formats
  localparam int unsigned RUN_W = 16;
  localparam int unsigned LEVEL_FRAC = 8;
  localparam int unsigned LEVEL_RUN_W = EQ_W + LEVEL_FRAC;
  localparam int unsigned COEF_RUN_FRAC = 10;
  localparam int unsigned COEF_RUN_W = COEF_W + COEF_RUN_FRAC;
  localparam int unsigned BIAS_RUN_FRAC = 8;
  localparam int unsigned BIAS_RUN_W = RUN_W;
  localparam int unsigned VAR_W = 16;
  localparam int unsigned VAR_MIN = 16;
  localparam int unsigned VAR_FRAC = 4;

  typedef logic [LEVELS-1:0][LEVEL_RUN_W-1:0] det_level_run_t;
  typedef logic [PATTERNS-1:0][COEF_RUN_W-1:0] det_coef_run_t;
  typedef logic [PATTERNS-1:0][BIAS_RUN_W-1:0] det_bias_run_t;
  typedef logic [PATTERNS-1:0][VAR_W-1:0] det_var_t;

  typedef struct packed {
    det_level_run_t level;
    det_coef_run_t  coef1;
    det_coef_run_t  coef2;
    det_bias_run_t  offset;
    det_var_t       variance;
    det_ivar_t      ivar;
    det_logvar_t    logvar;
  } det_run_t;

  // Round a running value to a pass-set value of the given width, halves up,
  // holding the top half step at the largest value
  function automatic logic signed [RUN_W:0] round_run(
      input logic signed [RUN_W-1:0] value, input int unsigned drop, input int unsigned width);
    logic signed [RUN_W:0] rounded;
    logic signed [RUN_W:0] high;
    rounded = ((RUN_W + 1)'(value) + (RUN_W + 1)'(1 << (drop - 1))) >>> drop;
    high = (RUN_W + 1)'((1 << (width - 1)) - 1);
    return (rounded > high) ? high : rounded;
  endfunction

  // Statistics sums, exact over a whole codeword
  localparam int unsigned SUM_LEVEL_W = 27;
  localparam int unsigned SUM_ERR_W = 25;
  localparam int unsigned SUM_WIDE_W = 35;

  // The product and variance sums are kept as a high part, a low part and a
  // pending carry of -1 to +1 into the high part, so that no adder spans the
  // whole sum in one clock. The low part is as wide as the widest addend.
  localparam int unsigned WIDE_LOW_W = 20;

  typedef struct packed {
    logic [SUM_WIDE_W-WIDE_LOW_W-1:0] high;
    logic [WIDE_LOW_W-1:0]            low;
    logic [1:0]                       carry;
  } det_wide_sum_t;

  typedef struct packed {
    logic [LEVELS-1:0][SUM_LEVEL_W-1:0] level;
    det_wide_sum_t [PATTERNS-1:0]       prod1;
    det_wide_sum_t [PATTERNS-1:0]       prod2;
    logic [PATTERNS-1:0][SUM_ERR_W-1:0] err;
    det_wide_sum_t [PATTERNS-1:0]       variance;
  } det_sums_t;

  // Shifted sums, limited to the range in which they can still move a value
  localparam int unsigned RUN_STEP_W = 18;
  localparam int signed RUN_STEP_MAX = (1 << (RUN_STEP_W - 1)) - 1;

  typedef struct packed {
    logic [LEVELS-1:0][RUN_STEP_W-1:0]   level;
    logic [PATTERNS-1:0][RUN_STEP_W-1:0] prod1;
    logic [PATTERNS-1:0][RUN_STEP_W-1:0] prod2;
    logic [PATTERNS-1:0][RUN_STEP_W-1:0] err;
    logic [PATTERNS-1:0][RUN_STEP_W-1:0] variance;
  } det_steps_t;

  // Resolve a split sum
  function automatic logic [SUM_WIDE_W-1:0] wide_sum_value(input det_wide_sum_t sum);
    return {sum.high + {{(SUM_WIDE_W - WIDE_LOW_W - 2) {sum.carry[1]}}, sum.carry}, sum.low};
  endfunction

  function automatic logic [RUN_STEP_W-1:0] limit_step(input logic signed [SUM_WIDE_W-1:0] value);
    if (value > SUM_WIDE_W'(RUN_STEP_MAX)) begin
      return RUN_STEP_W'(RUN_STEP_MAX);
    end else if (value < -SUM_WIDE_W'(RUN_STEP_MAX) - 1) begin
      return RUN_STEP_W'(-RUN_STEP_MAX - 1);
    end
    return RUN_STEP_W'(value);
  endfunction

  // Reciprocal of the variance mantissa, round(2^17 / (33 + 2 f))
  localparam logic [15:0][11:0] RECIP_TABLE = {
    12'd2081,
    12'd2149,
    12'd2222,
    12'd2300,
    12'd2383,
    12'd2473,
    12'd2570,
    12'd2675,
    12'd2789,
    12'd2913,
    12'd3048,
    12'd3197,
    12'd3361,
    12'd3542,
    12'd3745,
    12'd3972
  };

  // Base-2 logarithm of the variance mantissa, round(256 log2((33 + 2 f) / 32))
  localparam logic [15:0][7:0] LOG_TABLE = {
    8'd250,
    8'd238,
    8'd226,
    8'd213,
    8'd200,
    8'd186,
    8'd172,
    8'd157,
    8'd142,
    8'd126,
    8'd109,
    8'd92,
    8'd73,
    8'd54,
    8'd33,
    8'd11
  };

  localparam int unsigned LN2_Q9 = 355;
  localparam int unsigned LN_W = 21;

  // Take ln 2 into the logarithm table, G[f] * 355
  function automatic logic [15:0][LN_W-1:0] ln_table();
    logic [15:0][LN_W-1:0] table_value;
    for (int f = 0; f < 16; f++) begin
      table_value[f] = LN_W'(LOG_TABLE[f]) * LN_W'(LN2_Q9);
    end
    return table_value;
  endfunction

  localparam logic [15:0][LN_W-1:0] LN_TABLE = ln_table();

  // The natural log ((E - 4) * 256 + G[f]) * 355 is formed with the leading
  // one, so that the apply clock only multiplies it by the scale.
  typedef struct packed {
    logic [3:0]      lead;
    logic [3:0]      frac;
    logic [LN_W-1:0] ln;
  } det_norm_t;

  typedef det_norm_t [PATTERNS-1:0] det_norm_array_t;

  // Find the leading one of a variance, the four bits below it and its log
  function automatic det_norm_t normalize_variance(input logic [VAR_W-1:0] var_value);
    det_norm_t norm;
    norm.lead = '0;
    for (int b = 0; b < int'(VAR_W); b++) begin
      if (var_value[b]) begin
        norm.lead = 4'(b);
      end
    end
    norm.frac = 4'((var_value << (4'(VAR_W - 1) - norm.lead)) >> (VAR_W - 5));
    norm.ln   = LN_W'(norm.lead - 4'd4) * LN_W'(LN2_Q9 << 8) + LN_TABLE[norm.frac];
    return norm;
  endfunction

  // Inverse variance in units of 1/4096
  function automatic logic [IVAR_W-1:0] inverse_variance(
      input logic [3:0] lead, input logic [3:0] frac, input logic [SHIFT_W-1:0] scale);
    logic [15:0] product;
    logic [15:0] shifted;
    product = 16'(scale) * 16'(RECIP_TABLE[frac]);
    shifted = product >> (lead - 4'd1);
    return (shifted > 16'((1 << IVAR_W) - 1)) ? IVAR_W'((1 << IVAR_W) - 1) : IVAR_W'(shifted);
  endfunction

  // Log-variance term in units of 1/8 LLR step
  function automatic logic [LOGVAR_W-1:0] log_variance(input logic [LN_W-1:0] ln,
                                                       input logic [SHIFT_W-1:0] scale);
    logic [LN_W+SHIFT_W-1:0] product;
    logic [LN_W+SHIFT_W-1:0] rounded;
    product = (LN_W + SHIFT_W)'(scale) * (LN_W + SHIFT_W)'(ln);
    rounded = (product + (LN_W + SHIFT_W)'(1 << 16)) >> 17;
    return (rounded > (LN_W + SHIFT_W)'((1 << LOGVAR_W) - 1)) ? LOGVAR_W'((1 << LOGVAR_W) - 1) :
        LOGVAR_W'(rounded);
  endfunction

endpackage
