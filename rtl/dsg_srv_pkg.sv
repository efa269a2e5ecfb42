// Servo demodulator types

package dsg_srv_pkg;

  // Positions and steps
  localparam int unsigned SRV_FRAC_W = 16;
  localparam int unsigned SRV_BIT_W = 12;
  localparam int unsigned SRV_POS_W = SRV_BIT_W + SRV_FRAC_W;
  localparam int unsigned SRV_STEP_W = 16;
  localparam logic [SRV_STEP_W-1:0] SRV_STEP_MIN = 16'h1000;
  localparam logic [SRV_STEP_W-1:0] SRV_STEP_MAX = 16'h4000;
  localparam logic [SRV_STEP_W-1:0] SRV_STEP_RESET = 16'h1000;

  // DFT
  localparam int unsigned SRV_PHI_W = 8;
  localparam int unsigned SRV_QUARTER = 64;
  localparam int unsigned SRV_TABLE_W = 8;
  localparam int unsigned SRV_PROD_W = 16;
  localparam int unsigned SRV_SUM_W = 26;

  // CORDIC
  localparam int unsigned SRV_CORDIC_W = 28;
  localparam int unsigned SRV_CORDIC_ITERS = 16;
  localparam int unsigned SRV_Z_W = 20;
  localparam int unsigned SRV_ANGLE_W = 16;
  localparam int unsigned SRV_MAG_W = 27;
  localparam int unsigned SRV_TAG_W = 3;

  // Symbols
  localparam int unsigned SRV_TEMPLATE_LEN = 32;
  localparam int unsigned SRV_TEMPLATE_W = 8;
  localparam int unsigned SRV_SYM_PROD_W = 16;
  localparam int unsigned SRV_SYM_SUM_W = 21;
  localparam int unsigned SRV_SAM_MAX = 16;
  localparam int unsigned SRV_WEAK_W = 12;
  localparam int unsigned SRV_WEAK_SHIFT = 16;
  localparam int unsigned SRV_TRACK_MAX = 24;
  localparam int unsigned SRV_WEDGE_MAX = 12;
  localparam int unsigned SRV_BURSTS = 4;

  // Fixed latencies in channel clocks
  localparam int unsigned SRV_DELAY = 26;
  localparam int unsigned SRV_CORDIC_LAT = 18;
  localparam int unsigned SRV_DROP_LAT = 22;

  // Window tags at the CORDIC
  typedef enum logic [SRV_TAG_W-1:0] {
    SRV_TAG_PRE     = 3'd0,
    SRV_TAG_BURST_A = 3'd1,
    SRV_TAG_BURST_B = 3'd2,
    SRV_TAG_BURST_C = 3'd3,
    SRV_TAG_BURST_D = 3'd4
  } dsg_srv_tag_e;

  // Wedge status
  typedef enum logic [2:0] {
    SRV_OK         = 3'd0,
    SRV_REFUSED    = 3'd1,
    SRV_SAM_MISSED = 3'd2,
    SRV_GATE_DROP  = 3'd3
  } dsg_srv_status_e;

  typedef logic signed [SRV_TEMPLATE_W-1:0] dsg_srv_tpl_t;

  // Global servo format
  typedef struct packed {
    logic [8:0]                                      pre_len;
    logic [5:0]                                      settle;
    logic [6:0]                                      dft_len;
    logic [SRV_SAM_MAX-1:0]                          sam;
    logic [4:0]                                      sam_len;
    logic [3:0]                                      sam_window;
    logic [1:0]                                      sam_tol;
    logic [SRV_WEAK_W-1:0]                           weak_frac;
    logic [4:0]                                      track_bits;
    logic [3:0]                                      wedge_bits;
    logic [6:0]                                      burst_len;
    logic [4:0]                                      burst_gap;
    logic [2:0]                                      burst_edge;
    logic [SRV_ANGLE_W-1:0]                          phase_ofs;
    logic [7:0]                                      gain;
    logic [SRV_TEMPLATE_LEN-1:0][SRV_TEMPLATE_W-1:0] template_table;
  } dsg_srv_fmt_t;

  // Field valid bits
  typedef struct packed {
    logic [SRV_BURSTS-1:0] burst;
    logic                  wedge;
    logic                  track;
    logic                  sam;
    logic                  amp;
  } dsg_srv_valid_t;

  // Wedge result
  typedef struct packed {
    logic                                 reader;
    dsg_srv_status_e                      status;
    dsg_srv_valid_t                       valid;
    logic [SRV_BIT_W-1:0]                 sam_pos;
    logic [SRV_TRACK_MAX-1:0]             track;
    logic [SRV_WEDGE_MAX-1:0]             wedge;
    logic [SRV_BURSTS-1:0][SRV_MAG_W-1:0] burst;
    logic [SRV_MAG_W-1:0]                 amp;
  } dsg_srv_result_t;

  // Register reset values of the format
  localparam logic [8:0] SRV_PRE_LEN_RESET = 9'd64;
  localparam logic [5:0] SRV_SETTLE_RESET = 6'd12;
  localparam logic [6:0] SRV_DFT_LEN_RESET = 7'd16;
  localparam logic [SRV_SAM_MAX-1:0] SRV_SAM_RESET = 16'h0F31;
  localparam logic [4:0] SRV_SAM_LEN_RESET = 5'd16;
  localparam logic [3:0] SRV_SAM_WINDOW_RESET = 4'd8;
  localparam logic [1:0] SRV_SAM_TOL_RESET = 2'd1;
  localparam logic [SRV_WEAK_W-1:0] SRV_WEAK_RESET = 12'd1024;
  localparam logic [4:0] SRV_TRACK_BITS_RESET = 5'd16;
  localparam logic [3:0] SRV_WEDGE_BITS_RESET = 4'd8;
  localparam logic [6:0] SRV_BURST_LEN_RESET = 7'd32;
  localparam logic [4:0] SRV_BURST_GAP_RESET = 5'd4;
  localparam logic [2:0] SRV_BURST_EDGE_RESET = 3'd2;
  localparam logic [7:0] SRV_GAIN_RESET = 8'd128;

endpackage
