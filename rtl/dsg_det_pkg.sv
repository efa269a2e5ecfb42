// Detector constants

package dsg_det_pkg;

  import dsg_pkg::*;

  // Trellis shape
  localparam int unsigned STATES = 16;
  localparam int unsigned PATTERNS = 32;
  localparam int unsigned LEVELS = 8;
  localparam int unsigned DEPTH = WARMUP - 3;

  // Metric widths
  localparam int unsigned PM_W = 17;
  localparam int unsigned BM_W = 13;
  localparam int unsigned REL_W = 6;
  localparam int unsigned BM_MAX = (1 << BM_W) - 1;
  localparam int unsigned REL_MAX = (1 << REL_W) - 1;
  localparam int unsigned PM_START = 16384;
  localparam int signed LLR_MAX = (1 << (LLR_W - 1)) - 1;

  // Noise predictor tables
  localparam int unsigned NOISE_W = EQ_W + 1;
  localparam int unsigned PERR_W = 8;
  localparam int signed PERR_MAX = (1 << (PERR_W - 1)) - 1;
  localparam int unsigned COEF_W = 6;
  localparam int unsigned COEF_FRAC = 5;
  localparam int unsigned BIAS_W = 8;
  localparam int unsigned IVAR_W = 8;
  localparam int unsigned IVAR_FRAC = 10;
  localparam int unsigned IVAR_UNIT = 64;
  localparam int unsigned LOGVAR_W = 6;

  typedef logic [PATTERNS-1:0][COEF_W-1:0] det_coef_t;
  typedef logic [PATTERNS-1:0][BIAS_W-1:0] det_bias_t;
  typedef logic [PATTERNS-1:0][IVAR_W-1:0] det_ivar_t;
  typedef logic [PATTERNS-1:0][LOGVAR_W-1:0] det_logvar_t;
  typedef logic [LEVELS-1:0][EQ_W-1:0] det_level_t;
  typedef logic [PATTERNS-1:0][BM_W-1:0] det_bm_t;

endpackage
