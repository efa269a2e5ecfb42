// Dashoguz-PRML shared definitions

package dsg_pkg;

  // Build configuration
  typedef enum logic [0:0] {
    LMS_FULL      = 1'b0,
    LMS_SIGN_SIGN = 1'b1
  } dsg_lms_e;

  typedef struct packed {
    int unsigned lanes;
    int unsigned taps;
    dsg_lms_e    lms;
    int unsigned engines;
    int unsigned slots;
    int unsigned results;
    int unsigned readers;
  } dsg_cfg_t;

  localparam dsg_cfg_t DSG_LARGE = '{
      lanes: 8,
      taps: 10,
      lms: LMS_FULL,
      engines: 16,
      slots: 4,
      results: 12,
      readers: 2
  };

  localparam dsg_cfg_t DSG_SMALL = '{
      lanes: 4,
      taps: 8,
      lms: LMS_SIGN_SIGN,
      engines: 8,
      slots: 3,
      results: 6,
      readers: 1
  };

  // Build selected by the file list
`ifdef DSG_SMALL_BUILD
  localparam dsg_cfg_t DSG_BUILD = DSG_SMALL;
`else
  localparam dsg_cfg_t DSG_BUILD = DSG_LARGE;
`endif

  // Upper bounds over every build
  localparam int unsigned MAX_LANES = 8;
  localparam int unsigned MAX_TAPS = 10;
  localparam int unsigned MAX_SLOTS = 4;
  localparam int unsigned MAX_RESULTS = 16;
  localparam int unsigned MAX_READERS = 2;

  // Sample and loop widths
  localparam int unsigned ADC_W = 6;
  localparam int unsigned SMP_W = 8;
  localparam int unsigned EQ_W = 7;
  localparam int unsigned ERR_W = 8;
  localparam int unsigned TGT_W = 6;
  localparam int unsigned TAP_W = 10;
  localparam int unsigned GAIN_W = 8;
  localparam int unsigned PHASE_W = 7;
  localparam int unsigned POLE_W = 4;
  localparam int unsigned PRECOMP_W = 4;
  localparam int unsigned FREQ_W = 16;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned GEAR_W = 16;
  localparam int unsigned DET_VAR_W = 12;
  localparam int unsigned RD_DELAY_W = 4;
  localparam int unsigned AMP_W = 8;

  // Code and sector geometry
  localparam int unsigned CIRC = 256;
  localparam int unsigned BLOCK_ROWS = 16;
  localparam int unsigned BLOCK_COLS = 144;
  localparam int unsigned INFO_COLS = BLOCK_COLS - BLOCK_ROWS;
  localparam int unsigned CODE_BITS = CIRC * BLOCK_COLS;
  localparam int unsigned INFO_BITS = CIRC * INFO_COLS;
  localparam int unsigned HOST_WORDS = 1023;
  localparam int unsigned POST_BITS = 64;
  localparam int unsigned SLOT_BITS = CODE_BITS + POST_BITS;
  localparam int unsigned SMP_WORD_W = 256;
  localparam int unsigned SMP_PER_WORD = SMP_WORD_W / (EQ_W + 1);
  localparam int unsigned SMP_WORDS = SLOT_BITS / SMP_PER_WORD;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned APP_W = 8;
  localparam int unsigned MSG_W = 5;
  localparam int unsigned LLR_WORD_W = CIRC * LLR_W;
  localparam int unsigned RES_WORD_W = 256;
  localparam int unsigned RES_WORDS = INFO_BITS / RES_WORD_W;
  localparam int unsigned WARMUP = 48;

  // Index widths
  localparam int unsigned SLOT_IDX_W = 2;
  localparam int unsigned ENTRY_IDX_W = 4;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned STAT_SEQ_W = 7;
  localparam int unsigned ZONE_IDX_W = 5;
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned ITER_W = 4;
  localparam int unsigned COL_IDX_W = 8;
  localparam int unsigned SMP_ADDR_W = 11;
  localparam int unsigned RES_ADDR_W = 7;
  localparam int unsigned ZONES = 32;
  localparam int unsigned ZONE_WORDS = 16;
  localparam int unsigned ZONE_EXT_WORDS = 8;
  localparam int unsigned RECORDS = 16;

  // Host stream
  localparam int unsigned AXIS_W = 32;
  localparam int unsigned APB_ADDR_W = 12;

  // Zone parameter set, one table entry
  typedef struct packed {
    logic signed [TGT_W-1:0]        target_g0;
    logic signed [TGT_W-1:0]        target_g1;
    logic signed [TGT_W-1:0]        target_g2;
    logic [9:0]                     preamble_len;
    logic [10:0]                    gap_len;
    logic [3:0]                     sync_tol;
    logic [3:0]                     sync_margin;
    logic [9:0]                     lock_timeout;
    logic [5:0]                     sync_window;
    logic [ITER_W-1:0]              iter_local;
    logic [ITER_W-1:0]              iter_global;
    logic [2:0]                     ldpc_offset;
    logic [MAX_TAPS-1:0][TAP_W-1:0] tap_init;
    logic [SHIFT_W-1:0]             eq_mu_acq;
    logic [SHIFT_W-1:0]             eq_mu_trk;
    logic [SHIFT_W-1:0]             eq_leak;
    logic [GEAR_W-1:0]              eq_gear;
    logic [7:0]                     eq_err_thresh;
    logic [7:0]                     eq_err_limit;
    logic [GAIN_W-1:0]              gain_init;
    logic [SHIFT_W-1:0]             agc_acq;
    logic [SHIFT_W-1:0]             agc_trk;
    logic [GEAR_W-1:0]              agc_gear;
    logic [SHIFT_W-1:0]             tim_kp_acq;
    logic [SHIFT_W-1:0]             tim_kp_trk;
    logic [SHIFT_W-1:0]             tim_ki_acq;
    logic [SHIFT_W-1:0]             tim_ki_trk;
    logic [GEAR_W-1:0]              tim_gear;
    logic signed [FREQ_W-1:0]       tim_freq;
    logic [SHIFT_W-1:0]             dfe_acq;
    logic [SHIFT_W-1:0]             dfe_trk;
    logic signed [7:0]              asym_a;
    logic [7:0]                     ta_level;
    logic [7:0]                     ta_clip_count;
    logic [7:0]                     ta_release;
    logic [5:0]                     ta_hold;
    logic [POLE_W-1:0]              pole_code;
    logic [POLE_W-1:0]              pole_ta;
    logic [1:0]                     ta_retrip;
    logic [1:0]                     ta_gap_step;
    logic [7:0]                     tone_window;
    logic [5:0]                     tone_miss;
    logic [4:0]                     tone_hyst;
    logic [7:0][EQ_W-1:0]           det_level;
    logic [DET_VAR_W-1:0]           det_var_init;
    logic [SHIFT_W-1:0]             det_mu_coef;
    logic [SHIFT_W-1:0]             det_mu_level;
    logic [SHIFT_W-1:0]             det_mu_var;
    logic [SHIFT_W-1:0]             det_llr_scale;
    logic                           det_np_enable;
    logic                           det_level_adapt;
    logic [7:0][PRECOMP_W-1:0]      precomp;
    logic                           two_reader;
    logic                           primary;
    logic [RD_DELAY_W-1:0]          rd_delay;
    logic [MAX_TAPS-1:0][TAP_W-1:0] comb_tap_pri;
    logic [MAX_TAPS-1:0][TAP_W-1:0] comb_tap_sec;
    logic [GAIN_W-1:0]              sec_gain_init;
    logic signed [7:0]              sec_asym_a;
    logic [7:0]                     sec_amp_target;
    logic [SHIFT_W-1:0]             sec_agc_shift;
    logic [SHIFT_W-1:0]             sec_ofs_shift;
  } dsg_zone_t;

  // Global settings that travel with the zone set
  typedef struct packed {
    logic [31:0]                        sm1;
    logic [31:0]                        sm2;
    logic [5:0]                         sm_len;
    logic                               eq_freeze;
    logic                               loop_freeze;
    logic                               ta_enable;
    dsg_srv_pkg::dsg_srv_fmt_t          srv;
    logic [dsg_srv_pkg::SRV_STEP_W-1:0] srv_step;
  } dsg_glb_t;

  // Active set as seen by the channel domain
  typedef struct packed {
    logic                  valid;
    logic [ZONE_IDX_W-1:0] zone_id;
    logic [EPOCH_W-1:0]    epoch;
    dsg_zone_t             zone;
    dsg_glb_t              glb;
  } dsg_set_t;

  // Reader status of one sector
  typedef struct packed {
    logic             fallback;
    logic             two_reader;
    logic             primary;
    logic [AMP_W-1:0] amp1;
    logic [AMP_W-1:0] amp0;
  } dsg_rd_info_t;

  // Loop control from the read sequencer
  typedef struct packed {
    logic gate;
    logic start;
    logic locked;
    logic data_field;
    logic hold;
    logic restore;
    logic tap_hold;
  } dsg_loop_ctl_t;

  // Preamble correlator result
  typedef struct packed {
    logic               valid;
    logic               tone;
    logic               whole;
    logic signed [15:0] in_phase;
    logic signed [15:0] quadrature;
  } dsg_corr_t;

  // Sector flags carried in records and the status word
  typedef enum logic [3:0] {
    END_OK           = 4'd0,
    END_NO_TONE      = 4'd1,
    END_SYNC_TIMEOUT = 4'd2,
    END_GATE_DROP    = 4'd3,
    END_NO_ZONE      = 4'd4,
    END_NO_SLOT      = 4'd5,
    END_RECLAIMED    = 4'd6,
    END_ABORTED      = 4'd7,
    END_SERVO        = 4'd8
  } dsg_end_e;

  // Capture requests from the read sequencer to the buffer
  typedef struct packed {
    logic         open;
    logic         first;
    logic         beat;
    logic         last;
    logic         close;
    dsg_end_e     reason;
    logic         sm2_framed;
    dsg_rd_info_t rd_info;
    logic         no_sums;
  } dsg_cap_req_t;

  typedef struct packed {
    logic accept;
    logic refuse;
    logic alloc_ok;
    logic alloc_fail;
  } dsg_cap_rsp_t;

  // Descriptor fields the back end needs
  typedef struct packed {
    logic [SEQ_W-1:0]        seq;
    logic [ZONE_IDX_W-1:0]   zone_id;
    logic                    reload;
    logic signed [TGT_W-1:0] target_g0;
    logic signed [TGT_W-1:0] target_g1;
    logic signed [TGT_W-1:0] target_g2;
    logic [7:0][EQ_W-1:0]    det_level;
    logic [DET_VAR_W-1:0]    det_var_init;
    logic [SHIFT_W-1:0]      det_mu_coef;
    logic [SHIFT_W-1:0]      det_mu_level;
    logic [SHIFT_W-1:0]      det_mu_var;
    logic [SHIFT_W-1:0]      det_llr_scale;
    logic                    det_np_enable;
    logic                    det_level_adapt;
    logic [ITER_W-1:0]       iter_local;
    logic [ITER_W-1:0]       iter_global;
    logic [2:0]              ldpc_offset;
    logic [ITER_W-1:0]       global_iter;
    logic [3:0]              sm_tail;
    logic                    no_sums;
  } dsg_desc_t;

  // Detector pass grant and completion
  typedef struct packed {
    logic                  start;
    logic                  cancel;
    logic [SLOT_IDX_W-1:0] slot;
    dsg_desc_t             desc;
  } dsg_det_req_t;

  typedef struct packed {
    logic busy;
    logic done;
    logic sums_applied;
  } dsg_det_rsp_t;

  // Decoder run grant and completion
  typedef struct packed {
    logic                   start;
    logic                   cancel;
    logic [SLOT_IDX_W-1:0]  slot;
    logic [ENTRY_IDX_W-1:0] entry;
    dsg_desc_t              desc;
  } dsg_dec_req_t;

  typedef struct packed {
    logic              busy;
    logic              writeback;
    logic              done;
    logic              aborted;
    logic              converged;
    logic [ITER_W-1:0] local_iters;
  } dsg_dec_rsp_t;

  // Memory port requests into the buffer
  typedef struct packed {
    logic                  valid;
    logic [SLOT_IDX_W-1:0] slot;
    logic [SMP_ADDR_W-1:0] addr;
  } dsg_smp_rd_t;

  typedef struct packed {
    logic                  valid;
    logic [SLOT_IDX_W-1:0] slot;
    logic [COL_IDX_W-1:0]  col;
  } dsg_llr_rd_t;

  typedef struct packed {
    logic                  valid;
    logic [SLOT_IDX_W-1:0] slot;
    logic [COL_IDX_W-1:0]  col;
    logic [LLR_WORD_W-1:0] data;
  } dsg_llr_wr_t;

  typedef struct packed {
    logic                   valid;
    logic [ENTRY_IDX_W-1:0] entry;
    logic [RES_ADDR_W-1:0]  addr;
    logic [RES_WORD_W-1:0]  data;
  } dsg_res_wr_t;

  typedef struct packed {
    logic                   valid;
    logic [ENTRY_IDX_W-1:0] entry;
    logic [RES_ADDR_W-1:0]  addr;
  } dsg_res_rd_t;

  // Record handed from the buffer to the output
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic                   has_data;
    logic [ENTRY_IDX_W-1:0] entry;
    dsg_end_e               reason;
    logic                   sm2_framed;
    logic                   converged;
    logic                   partial;
    logic                   sums_applied;
    logic [ZONE_IDX_W-1:0]  zone_id;
    logic [ITER_W-1:0]      global_iters;
    logic [ITER_W-1:0]      local_iters;
    dsg_rd_info_t           rd_info;
  } dsg_rec_t;

  // Status word on the read stream, bit 31 first
  typedef struct packed {
    logic                  error;
    logic                  aborted;
    logic                  sums_applied;
    logic                  sm2_framed;
    logic                  partial;
    logic                  converged;
    logic                  crc_ok;
    logic                  has_data;
    dsg_end_e              reason;
    logic [ITER_W-1:0]     local_iters;
    logic [ITER_W-1:0]     global_iters;
    logic [ZONE_IDX_W-1:0] zone_id;
    logic [STAT_SEQ_W-1:0] seq;
  } dsg_status_t;

  // Write-path sector status
  typedef struct packed {
    logic done;
    logic underrun;
    logic gate_drop;
    logic bad_last;
    logic refused;
  } dsg_wr_status_t;

  // Extra start wait of a two-reader zone, ceil(rd_delay / lanes) clocks
  localparam int unsigned WAIT_W = 3;

  // The function reads three fields of its arguments
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [WAIT_W-1:0] reader_wait(input dsg_zone_t zone, input dsg_cfg_t cfg);
    logic [RD_DELAY_W:0] clocks;
    clocks = ({1'b0, zone.rd_delay} + (RD_DELAY_W + 1)'(cfg.lanes - 1)) >> $clog2(cfg.lanes);
    if (cfg.readers < 2 || !zone.two_reader) begin
      clocks = '0;
    end
    return WAIT_W'(clocks);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Level of three NRZ bits through the target (bit 2 is the newest)
  function automatic logic signed [EQ_W-1:0] target_level(
      input logic signed [TGT_W-1:0] g0, input logic signed [TGT_W-1:0] g1,
      input logic signed [TGT_W-1:0] g2, input logic [2:0] bits);
    logic signed [EQ_W-1:0] term0;
    logic signed [EQ_W-1:0] term1;
    logic signed [EQ_W-1:0] term2;
    logic signed [EQ_W-1:0] sum;
    term0 = EQ_W'(g0);
    term1 = EQ_W'(g1);
    term2 = EQ_W'(g2);
    sum   = (bits[2] ? term0 : -term0) + (bits[1] ? term1 : -term1) + (bits[0] ? term2 : -term2);
    return sum;
  endfunction

endpackage
