// Register file and zone table testbench

module tb_regs;
  import dsg_pkg::*;

  localparam dsg_cfg_t CFG = DSG_BUILD;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned APB_TIMEOUT = 4000;

  // Register addresses from the register map
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_BUILD = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_ZONE_SEL = 12'h00C;
  localparam logic [11:0] A_ZONE_STATUS = 12'h010;
  localparam logic [11:0] A_SM1 = 12'h014;
  localparam logic [11:0] A_SM2 = 12'h018;
  localparam logic [11:0] A_SM_LEN = 12'h01C;
  localparam logic [11:0] A_INT_STATUS = 12'h020;
  localparam logic [11:0] A_INT_ENABLE = 12'h024;
  localparam logic [11:0] A_LAST_STATUS = 12'h028;
  localparam logic [11:0] A_RECORD_COUNT = 12'h02C;
  localparam logic [11:0] A_ERROR_COUNT = 12'h030;
  localparam logic [11:0] A_OVERRUN_COUNT = 12'h034;
  localparam logic [11:0] A_WR_STATUS = 12'h038;
  localparam logic [11:0] A_WR_COUNT = 12'h03C;
  localparam logic [11:0] A_SRV_PRE = 12'h040;
  localparam logic [11:0] A_SRV_SAM = 12'h044;
  localparam logic [11:0] A_SRV_FIELDS = 12'h048;
  localparam logic [11:0] A_SRV_BURST = 12'h04C;
  localparam logic [11:0] A_SRV_PHASE = 12'h050;
  localparam logic [11:0] A_SRV_GAIN = 12'h054;
  localparam logic [11:0] A_SRV_WEAK = 12'h058;
  localparam logic [11:0] A_READERS = 12'h05C;
  localparam logic [11:0] A_LAST_READERS = 12'h060;
  localparam logic [11:0] A_SRV_STATUS = 12'h080;
  localparam logic [11:0] A_SRV_SAM_POS = 12'h084;
  localparam logic [11:0] A_SRV_TRACK = 12'h088;
  localparam logic [11:0] A_SRV_WEDGE = 12'h08C;
  localparam logic [11:0] A_SRV_BURST_A = 12'h090;
  localparam logic [11:0] A_SRV_AMP = 12'h0A0;
  localparam logic [11:0] A_SRV_COUNT = 12'h0A4;
  localparam logic [11:0] A_SRV_TEMPLATE = 12'h100;
  localparam logic [11:0] A_SRV_STEP = 12'h180;

  // Servo step reset value, and the first half of the default template of the
  // servo chapter. The format registers' reset values come from the vector file.
  localparam int unsigned SRV_FORMAT_REGS = 7;
  localparam int unsigned SRV_RULE_MAX = 1024;
  localparam logic [15:0] SRV_STEP_RESET = 16'h1000;
  localparam int TEMPLATE_HALF[16] = '{
      96,
      86,
      72,
      57,
      45,
      34,
      24,
      15,
      6,
      -5,
      -19,
      -36,
      -57,
      -83,
      -109,
      -127
  };
  localparam logic [11:0] A_TABLE = 12'h800;
  localparam logic [11:0] A_TWO_TABLE = 12'h400;

  // Two-reader words 16 to 23 of a zone entry and their stored bits
  localparam int unsigned TWO_WORDS = 8;
  localparam logic [31:0] TWO_MASKS[TWO_WORDS] = '{
      32'hFFFF_FFFF,
      32'h3FFF_FFFF,
      32'h3FFF_FFFF,
      32'hFFFF_3FFF,
      32'h3FFF_FFFF,
      32'h3FFF_FFFF,
      32'h3FFF_FFFF,
      32'hFFFF_03FF
  };

  // Zone entry fields as {word, lowest bit, width}
  localparam int unsigned FIELDS = 70;
  localparam int FIELD_LIST[FIELDS][3] = '{
      '{0, 0, 6},
      '{0, 6, 2},
      '{0, 8, 6},
      '{0, 14, 2},
      '{0, 16, 6},
      '{0, 24, 8},
      '{1, 0, 10},
      '{1, 10, 6},
      '{1, 16, 11},
      '{1, 27, 5},
      '{2, 0, 4},
      '{2, 4, 4},
      '{2, 8, 4},
      '{2, 12, 4},
      '{2, 16, 10},
      '{2, 26, 6},
      '{3, 0, 4},
      '{3, 4, 4},
      '{3, 8, 4},
      '{3, 12, 1},
      '{3, 13, 1},
      '{3, 16, 3},
      '{3, 20, 12},
      '{4, 0, 10},
      '{4, 10, 10},
      '{4, 20, 10},
      '{5, 0, 10},
      '{5, 10, 10},
      '{5, 20, 10},
      '{6, 0, 10},
      '{6, 10, 10},
      '{6, 20, 10},
      '{7, 0, 10},
      '{7, 10, 6},
      '{7, 16, 4},
      '{7, 20, 4},
      '{7, 24, 4},
      '{7, 28, 4},
      '{8, 0, 16},
      '{8, 16, 8},
      '{8, 24, 8},
      '{9, 0, 8},
      '{9, 8, 4},
      '{9, 12, 4},
      '{9, 16, 16},
      '{10, 0, 4},
      '{10, 4, 4},
      '{10, 8, 4},
      '{10, 12, 4},
      '{10, 16, 16},
      '{11, 0, 16},
      '{11, 16, 4},
      '{11, 20, 4},
      '{11, 24, 8},
      '{12, 0, 8},
      '{12, 8, 8},
      '{12, 16, 4},
      '{12, 20, 4},
      '{12, 24, 8},
      '{13, 0, 7},
      '{13, 8, 7},
      '{13, 16, 7},
      '{13, 24, 7},
      '{14, 0, 7},
      '{14, 8, 7},
      '{14, 16, 7},
      '{14, 24, 7},
      '{15, 0, 16},
      '{15, 16, 8},
      '{15, 24, 8}
  };

  // Clocks with half periods in picoseconds
  int unsigned chan_half = 1111;
  int unsigned host_half = 1111;
  logic        clk = 1'b0;
  logic        host_clk = 1'b0;

  always begin
    #(chan_half) clk = ~clk;
  end

  always begin
    #(host_half) host_clk = ~host_clk;
  end

  int unsigned errors = 0;
  int unsigned host_cycles = 0;

  always @(posedge host_clk) begin
    host_cycles <= host_cycles + 1;
    if (host_cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d host clocks", host_cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Device under test with the reset bridge in front
  logic                                          rst_n = 1'b0;
  logic                                          host_rst_n = 1'b0;
  logic                                          chan_rst_n;
  logic                                          host_core_rst_n;
  logic                                          chan_xing_rst_n;
  logic                                          host_xing_rst_n;
  logic                                          host_chan_reset;
  logic                                          psel = 1'b0;
  logic                                          penable = 1'b0;
  logic                                          pwrite = 1'b0;
  logic                         [APB_ADDR_W-1:0] paddr = '0;
  logic                         [          31:0] pwdata = '0;
  logic                         [           3:0] pstrb = '0;
  logic                         [           2:0] pprot = '0;
  logic                                          pready;
  logic                         [          31:0] prdata;
  logic                                          pslverr;
  logic                                          irq;
  logic                                          stat_valid = 1'b0;
  dsg_status_t                                   stat = '0;
  dsg_rd_info_t                                  stat_rd_info = '0;
  logic                                          chan_idle = 1'b1;
  dsg_set_t                                      set;
  logic                                          set_load;
  logic                                          zone_busy;
  logic                                          overrun_pulse = 1'b0;
  logic                                          wr_status_valid = 1'b0;
  dsg_wr_status_t                                wr_status = '0;
  logic                                          srv_res_send = 1'b0;
  dsg_srv_pkg::dsg_srv_result_t                  srv_res = '0;
  logic                                          srv_res_busy;
  logic                                          srv_valid;
  dsg_srv_pkg::dsg_srv_result_t                  srv_result;

  dsg_reset_bridge u_bridge (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_clk       (host_clk),
      .host_rst_n     (host_rst_n),
      .chan_rst_n     (chan_rst_n),
      .host_core_rst_n(host_core_rst_n),
      .chan_xing_rst_n(chan_xing_rst_n),
      .host_xing_rst_n(host_xing_rst_n),
      .host_chan_reset(host_chan_reset)
  );

  dsg_regs #(
      .CFG(CFG)
  ) u_dut (
      .host_clk       (host_clk),
      .host_rst_n     (host_core_rst_n),
      .host_xing_rst_n(host_xing_rst_n),
      .host_chan_reset(host_chan_reset),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .irq            (irq),
      .stat_valid     (stat_valid),
      .stat           (stat),
      .stat_rd_info   (stat_rd_info),
      .clk            (clk),
      .rst_n          (chan_rst_n),
      .chan_xing_rst_n(chan_xing_rst_n),
      .chan_idle      (chan_idle),
      .set            (set),
      .set_load       (set_load),
      .zone_busy      (zone_busy),
      .overrun_pulse  (overrun_pulse),
      .wr_status_valid(wr_status_valid),
      .wr_status      (wr_status),
      .srv_res_send   (srv_res_send),
      .srv_res        (srv_res),
      .srv_res_busy   (srv_res_busy),
      .srv_valid      (srv_valid),
      .srv_result     (srv_result)
  );

  // Shadow of the zone table and the global registers
  logic [31:0] table_shadow[ZONES][ZONE_WORDS];
  logic [31:0] two_shadow[ZONES][TWO_WORDS];
  logic [31:0] word_masks[ZONE_WORDS];
  logic [2:0] ctrl_shadow;
  logic [31:0] sm1_shadow;
  logic [31:0] sm2_shadow;
  logic [5:0] sm_len_shadow;

  function automatic logic [31:0] field_bits(input logic [31:0] word, input int lsb,
                                             input int width);
    return (word >> lsb) & ((64'd1 << width) - 1);
  endfunction

  // Expected zone set from sixteen words, written from the field table of the register map
  function automatic dsg_zone_t expect_zone(input logic [31:0] w[ZONE_WORDS]);
    dsg_zone_t z;
    z = '0;
    z.target_g0 = TGT_W'(field_bits(w[0], 0, 6));
    z.target_g1 = TGT_W'(field_bits(w[0], 8, 6));
    z.target_g2 = TGT_W'(field_bits(w[0], 16, 6));
    z.preamble_len = 10'(field_bits(w[1], 0, 10));
    z.gap_len = 11'(field_bits(w[1], 16, 11));
    z.ta_release = 8'(field_bits(w[0], 24, 8));
    z.ta_hold = 6'(field_bits(w[1], 10, 6));
    z.sync_tol = 4'(field_bits(w[2], 0, 4));
    z.sync_margin = 4'(field_bits(w[7], 28, 4));
    z.lock_timeout = 10'(field_bits(w[2], 16, 10));
    z.sync_window = 6'(field_bits(w[2], 26, 6));
    z.iter_local = 4'(field_bits(w[3], 0, 4));
    z.iter_global = 4'(field_bits(w[3], 8, 4));
    z.ldpc_offset = 3'(field_bits(w[3], 16, 3));
    z.det_mu_coef = 4'(field_bits(w[2], 4, 4));
    z.det_mu_level = 4'(field_bits(w[2], 8, 4));
    z.det_mu_var = 4'(field_bits(w[2], 12, 4));
    z.det_llr_scale = 4'(field_bits(w[3], 4, 4));
    z.det_np_enable = 1'(field_bits(w[3], 12, 1));
    z.det_level_adapt = 1'(field_bits(w[3], 13, 1));
    z.det_var_init = DET_VAR_W'(field_bits(w[3], 20, 12));
    for (int t = 0; t < 9; t++) begin
      z.tap_init[t] = TAP_W'(field_bits(w[4+t/3], 10 * (t % 3), 10));
    end
    z.tap_init[9] = TAP_W'(field_bits(w[7], 0, 10));
    z.eq_mu_acq = 4'(field_bits(w[7], 16, 4));
    z.eq_mu_trk = 4'(field_bits(w[7], 20, 4));
    z.eq_leak = 4'(field_bits(w[7], 24, 4));
    z.eq_gear = 16'(field_bits(w[8], 0, 16));
    z.eq_err_thresh = 8'(field_bits(w[8], 16, 8));
    z.eq_err_limit = 8'(field_bits(w[8], 24, 8));
    z.gain_init = 8'(field_bits(w[9], 0, 8));
    z.agc_acq = 4'(field_bits(w[9], 8, 4));
    z.agc_trk = 4'(field_bits(w[9], 12, 4));
    z.agc_gear = 16'(field_bits(w[9], 16, 16));
    z.tim_kp_acq = 4'(field_bits(w[10], 0, 4));
    z.tim_kp_trk = 4'(field_bits(w[10], 4, 4));
    z.tim_ki_acq = 4'(field_bits(w[10], 8, 4));
    z.tim_ki_trk = 4'(field_bits(w[10], 12, 4));
    z.tim_gear = 16'(field_bits(w[10], 16, 16));
    z.tim_freq = 16'(field_bits(w[11], 0, 16));
    z.dfe_acq = 4'(field_bits(w[11], 16, 4));
    z.dfe_trk = 4'(field_bits(w[11], 20, 4));
    z.asym_a = 8'(field_bits(w[11], 24, 8));
    z.ta_level = 8'(field_bits(w[12], 0, 8));
    z.ta_clip_count = 8'(field_bits(w[12], 8, 8));
    z.pole_code = 4'(field_bits(w[12], 16, 4));
    z.pole_ta = 4'(field_bits(w[12], 20, 4));
    z.ta_retrip = 2'(field_bits(w[0], 6, 2));
    z.ta_gap_step = 2'(field_bits(w[0], 14, 2));
    z.tone_window = 8'(field_bits(w[12], 24, 8));
    z.tone_miss = 6'(field_bits(w[7], 10, 6));
    z.tone_hyst = 5'(field_bits(w[1], 27, 5));
    for (int k = 0; k < 8; k++) begin
      z.det_level[k] = EQ_W'(field_bits(w[13+k/4], 8 * (k % 4), 7));
      z.precomp[k]   = 4'(field_bits(w[15], 4 * k, 4));
    end
    return z;
  endfunction

  // What a two-reader word reads back, 0 in a one-reader build
  function automatic logic [31:0] two_readback(input int zone, input int word);
    return (CFG.readers > 1) ? two_shadow[zone][word] : 32'd0;
  endfunction

  // Expected two-reader fields of a zone set from its words 16 to 23
  function automatic dsg_zone_t expect_two(input int zone);
    dsg_zone_t z;
    logic [31:0] w[TWO_WORDS];
    z = '0;
    for (int k = 0; k < int'(TWO_WORDS); k++) w[k] = two_readback(zone, k);
    for (int t = 0; t < 9; t++) begin
      z.comb_tap_pri[t] = TAP_W'(field_bits(w[t/3], 10 * (t % 3), 10));
      z.comb_tap_sec[t] = TAP_W'(field_bits(w[4+t/3], 10 * (t % 3), 10));
    end
    z.comb_tap_pri[9] = TAP_W'(field_bits(w[3], 0, 10));
    z.comb_tap_sec[9] = TAP_W'(field_bits(w[7], 0, 10));
    z.two_reader = 1'(field_bits(w[0], 30, 1));
    z.primary = 1'(field_bits(w[0], 31, 1));
    z.rd_delay = RD_DELAY_W'(field_bits(w[3], 10, 4));
    z.sec_agc_shift = SHIFT_W'(field_bits(w[3], 16, 4));
    z.sec_ofs_shift = SHIFT_W'(field_bits(w[3], 20, 4));
    z.sec_amp_target = 8'(field_bits(w[3], 24, 8));
    z.sec_gain_init = GAIN_W'(field_bits(w[7], 16, 8));
    z.sec_asym_a = 8'(field_bits(w[7], 24, 8));
    return z;
  endfunction

  // Expected zone set of a whole entry, its sixteen words and the zone's two-reader words
  function automatic dsg_zone_t expect_entry(input logic [31:0] w[ZONE_WORDS], input int zone);
    dsg_zone_t z;
    dsg_zone_t two;
    z = expect_zone(w);
    two = expect_two(zone);
    z.two_reader = two.two_reader;
    z.primary = two.primary;
    z.rd_delay = two.rd_delay;
    z.comb_tap_pri = two.comb_tap_pri;
    z.comb_tap_sec = two.comb_tap_sec;
    z.sec_gain_init = two.sec_gain_init;
    z.sec_asym_a = two.sec_asym_a;
    z.sec_amp_target = two.sec_amp_target;
    z.sec_agc_shift = two.sec_agc_shift;
    z.sec_ofs_shift = two.sec_ofs_shift;
    return z;
  endfunction

  // Expected LAST_READERS of a reader status, bits [18:8] 0 with one reader
  function automatic logic [31:0] readers_word(input dsg_rd_info_t info);
    logic [31:0] word;
    word = 32'(info);
    if (CFG.readers < 2) word[18:8] = '0;
    return word;
  endfunction

  // Servo register words as written, and their fields
  logic [31:0] srv_word_shadow[SRV_FORMAT_REGS];
  logic [31:0] srv_reset[SRV_FORMAT_REGS];
  logic [11:0] srv_format_addrs[SRV_FORMAT_REGS] = '{
      A_SRV_PRE,
      A_SRV_SAM,
      A_SRV_FIELDS,
      A_SRV_BURST,
      A_SRV_PHASE,
      A_SRV_GAIN,
      A_SRV_WEAK
  };

  // Servo register writes of the vector file and whether each is refused
  int unsigned srv_rules = 0;
  logic [11:0] rule_addr[SRV_RULE_MAX];
  logic [31:0] rule_data[SRV_RULE_MAX];
  logic rule_refuse[SRV_RULE_MAX];
  string rule_label[SRV_RULE_MAX];
  logic [7:0] template_shadow[32];
  logic [15:0] step_shadow[ZONES];

  function automatic dsg_srv_pkg::dsg_srv_fmt_t expect_srv_fmt();
    dsg_srv_pkg::dsg_srv_fmt_t f;
    f.pre_len = srv_word_shadow[0][8:0];
    f.settle = srv_word_shadow[0][21:16];
    f.dft_len = srv_word_shadow[0][30:24];
    f.sam = srv_word_shadow[1][15:0];
    f.sam_len = srv_word_shadow[1][20:16];
    f.sam_window = srv_word_shadow[1][27:24];
    f.sam_tol = srv_word_shadow[1][29:28];
    f.track_bits = srv_word_shadow[2][4:0];
    f.wedge_bits = srv_word_shadow[2][11:8];
    f.burst_len = srv_word_shadow[3][6:0];
    f.burst_gap = srv_word_shadow[3][12:8];
    f.burst_edge = srv_word_shadow[3][18:16];
    f.phase_ofs = srv_word_shadow[4][15:0];
    f.gain = srv_word_shadow[5][7:0];
    f.weak_frac = srv_word_shadow[6][11:0];
    for (int t = 0; t < 32; t++) begin
      f.template_table[t] = template_shadow[t];
    end
    return f;
  endfunction

  function automatic dsg_glb_t expect_glb();
    dsg_glb_t g;
    g.srv = expect_srv_fmt();
    g.srv_step = 'x;
    g.sm1 = sm1_shadow;
    g.sm2 = sm2_shadow;
    g.sm_len = sm_len_shadow;
    g.eq_freeze = ctrl_shadow[0];
    g.loop_freeze = ctrl_shadow[1];
    g.ta_enable = ctrl_shadow[2];
    return g;
  endfunction

  // Compare the active set field by field
  task automatic compare_set(input string label, input logic [ZONE_IDX_W-1:0] zone,
                             input logic [31:0] w[ZONE_WORDS], input dsg_glb_t glb);
    dsg_zone_t z;
    z = expect_zone(w);
    glb.srv_step = step_shadow[zone];
    if (!set.valid) fail($sformatf("%s: set not valid", label));
    if (set.zone_id !== zone)
      fail($sformatf("%s: zone_id %0d, expected %0d", label, set.zone_id, zone));
    if (set.glb !== glb)
      fail($sformatf("%s: global settings %h, expected %h", label, set.glb, glb));
    if (set.zone.target_g0 !== z.target_g0 || set.zone.target_g1 !== z.target_g1 ||
        set.zone.target_g2 !== z.target_g2)
      fail($sformatf("%s: target differs", label));
    if (set.zone.preamble_len !== z.preamble_len || set.zone.gap_len !== z.gap_len)
      fail($sformatf("%s: field lengths differ", label));
    if (set.zone.sync_tol !== z.sync_tol || set.zone.lock_timeout !== z.lock_timeout ||
        set.zone.sync_window !== z.sync_window || set.zone.sync_margin !== z.sync_margin)
      fail($sformatf("%s: sync fields differ", label));
    if (set.zone.iter_local !== z.iter_local || set.zone.iter_global !== z.iter_global ||
        set.zone.ldpc_offset !== z.ldpc_offset)
      fail($sformatf("%s: decoder fields differ", label));
    if (set.zone.tap_init !== z.tap_init) fail($sformatf("%s: tap_init differs", label));
    if (set.zone.eq_mu_acq !== z.eq_mu_acq || set.zone.eq_mu_trk !== z.eq_mu_trk ||
        set.zone.eq_leak !== z.eq_leak || set.zone.eq_gear !== z.eq_gear ||
        set.zone.eq_err_thresh !== z.eq_err_thresh || set.zone.eq_err_limit !== z.eq_err_limit)
      fail($sformatf("%s: equalizer fields differ", label));
    if (set.zone.gain_init !== z.gain_init || set.zone.agc_acq !== z.agc_acq ||
        set.zone.agc_trk !== z.agc_trk || set.zone.agc_gear !== z.agc_gear)
      fail($sformatf("%s: gain fields differ", label));
    if (set.zone.tim_kp_acq !== z.tim_kp_acq || set.zone.tim_kp_trk !== z.tim_kp_trk ||
        set.zone.tim_ki_acq !== z.tim_ki_acq || set.zone.tim_ki_trk !== z.tim_ki_trk ||
        set.zone.tim_gear !== z.tim_gear || set.zone.tim_freq !== z.tim_freq)
      fail($sformatf("%s: timing fields differ", label));
    if (set.zone.dfe_acq !== z.dfe_acq || set.zone.dfe_trk !== z.dfe_trk ||
        set.zone.asym_a !== z.asym_a)
      fail($sformatf("%s: front-end fields differ", label));
    if (set.zone.ta_level !== z.ta_level || set.zone.ta_clip_count !== z.ta_clip_count ||
        set.zone.ta_release !== z.ta_release || set.zone.ta_hold !== z.ta_hold ||
        set.zone.pole_code !== z.pole_code || set.zone.pole_ta !== z.pole_ta ||
        set.zone.ta_retrip !== z.ta_retrip || set.zone.ta_gap_step !== z.ta_gap_step ||
        set.zone.tone_window !== z.tone_window)
      fail($sformatf("%s: asperity fields differ", label));
    if (set.zone.tone_miss !== z.tone_miss || set.zone.tone_hyst !== z.tone_hyst)
      fail($sformatf("%s: tone guard fields differ", label));
    if (set.zone.det_level !== z.det_level) fail($sformatf("%s: det_level differs", label));
    if (set.zone.det_var_init !== z.det_var_init || set.zone.det_mu_coef !== z.det_mu_coef ||
        set.zone.det_mu_level !== z.det_mu_level || set.zone.det_mu_var !== z.det_mu_var ||
        set.zone.det_llr_scale !== z.det_llr_scale || set.zone.det_np_enable !== z.det_np_enable ||
        set.zone.det_level_adapt !== z.det_level_adapt)
      fail($sformatf("%s: detector fields differ", label));
    if (set.zone.precomp !== z.precomp) fail($sformatf("%s: precomp differs", label));
    z = expect_two(int'(zone));
    if (set.zone.comb_tap_pri !== z.comb_tap_pri || set.zone.comb_tap_sec !== z.comb_tap_sec)
      fail($sformatf("%s: combination taps differ", label));
    if (set.zone.two_reader !== z.two_reader || set.zone.primary !== z.primary ||
        set.zone.rd_delay !== z.rd_delay)
      fail($sformatf("%s: reader mode fields differ", label));
    if (set.zone.sec_agc_shift !== z.sec_agc_shift || set.zone.sec_ofs_shift !== z.sec_ofs_shift ||
        set.zone.sec_amp_target !== z.sec_amp_target || set.zone.sec_gain_init !== z.sec_gain_init ||
        set.zone.sec_asym_a !== z.sec_asym_a)
      fail($sformatf("%s: secondary fields differ", label));
  endtask

  // APB master
  logic [31:0] last_rdata;
  bit          last_err;
  int          last_waits;

  // Drive one picosecond after an edge and sample in mid-cycle, so no update races an edge
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'b0000;
    pprot   = 3'($urandom);
    @(posedge host_clk);
    #1;
    penable = 1'b1;
    last_waits = 0;
    forever begin
      @(negedge host_clk);
      if (pready) break;
      last_waits++;
      if (last_waits > APB_TIMEOUT) begin
        fail($sformatf("APB access to %h never completed", addr));
        break;
      end
    end
    last_rdata = prdata;
    last_err   = pslverr;
    @(posedge host_clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    apb(1'b1, addr, data, strb);
    if (last_err) fail($sformatf("write to %h answered PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    apb(1'b0, addr, '0, 4'h0);
    data = last_rdata;
    if (last_err) fail($sformatf("read of %h answered PSLVERR", addr));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value, input string label);
    logic [31:0] data;
    apb_read(addr, data);
    if (data !== value) fail($sformatf("%s: %h reads %h, expected %h", label, addr, data, value));
  endtask

  // Zone table access through the shadow
  function automatic logic [11:0] table_addr(input int zone, input int word);
    return A_TABLE + 12'(64 * zone + 4 * word);
  endfunction

  task automatic table_write(input int zone, input int word, input logic [31:0] data,
                             input logic [3:0] strb = 4'hF);
    logic [31:0] merged;
    apb_write(table_addr(zone, word), data, strb);
    merged = table_shadow[zone][word];
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    end
    table_shadow[zone][word] = merged & word_masks[word];
  endtask

  function automatic logic [11:0] two_addr(input int zone, input int word);
    return A_TWO_TABLE + 12'(32 * zone + 4 * word);
  endfunction

  task automatic two_write(input int zone, input int word, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] merged;
    apb_write(two_addr(zone, word), data, strb);
    merged = two_shadow[zone][word];
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    end
    two_shadow[zone][word] = merged & TWO_MASKS[word];
  endtask

  task automatic fill_zone(input int zone);
    for (int w = 0; w < ZONE_WORDS; w++) begin
      table_write(zone, w, $urandom);
    end
    for (int w = 0; w < int'(TWO_WORDS); w++) begin
      two_write(zone, w, $urandom);
    end
  endtask

  // Monitor of set loads and set stability
  int unsigned               load_count = 0;
  logic        [EPOCH_W-1:0] last_load_epoch = '0;
  dsg_set_t                  set_previous;
  logic                      idle_previous = 1'b0;
  bit                        strict_epoch = 1'b1;

  always @(posedge clk) begin
    if (chan_rst_n) begin
      if (set_load) begin
        load_count <= load_count + 1;
        if (!idle_previous) fail("set_load without chan_idle in the clock before");
        if (!set.valid) fail("set_load with an invalid set");
        if (strict_epoch && set.epoch != EPOCH_W'(last_load_epoch + 1'b1)) begin
          fail($sformatf("epoch %0d after %0d", set.epoch, last_load_epoch));
        end
        last_load_epoch <= set.epoch;
      end else if (set !== set_previous && $time > 0) begin
        fail("set changed without set_load");
      end
    end
    set_previous  <= set;
    idle_previous <= chan_idle;
  end

  // Commit through ZONE_SEL
  task automatic commit(input logic [ZONE_IDX_W-1:0] zone, input bit expect_quick = 1'b0);
    int unsigned loads_before;
    loads_before = load_count;
    apb_write(A_ZONE_SEL, {27'd0, zone});
    if (expect_quick && last_waits > 3) begin
      fail($sformatf("ZONE_SEL write during a channel reset waited %0d clocks", last_waits));
    end
    // A gate raised from now on must see zone_busy, or the set is already loaded
    if (!expect_quick && !zone_busy && load_count == loads_before && !set_load) begin
      fail("zone_busy low when the ZONE_SEL write completed and nothing loaded");
    end
  endtask

  task automatic wait_load(input int unsigned loads_before, input string label);
    int unsigned guard = 0;
    while (load_count == loads_before) begin
      @(posedge clk);
      guard++;
      if (guard > 5000) begin
        fail($sformatf("%s: set never loaded", label));
        break;
      end
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic check_zone_status(input logic [ZONE_IDX_W-1:0] zone, input bit valid,
                                   input bit busy, input string label);
    logic [31:0] data;
    int unsigned guard = 0;
    // Wait for the report to cross
    do begin
      apb_read(A_ZONE_STATUS, data);
      guard++;
    end while (guard < 50 && (data[9] !== busy || data[8] !== valid));
    if (data[4:0] !== zone && valid)
      fail($sformatf("%s: active zone %0d, expected %0d", label, data[4:0], zone));
    if (data[8] !== valid) fail($sformatf("%s: active valid %0b", label, data[8]));
    if (data[9] !== busy) fail($sformatf("%s: busy %0b", label, data[9]));
    if (valid && data[15:12] !== set.epoch) begin
      fail($sformatf("%s: epoch %0d, channel has %0d", label, data[15:12], set.epoch));
    end
  endtask

  task automatic wait_host(input int unsigned count);
    repeat (count) @(posedge host_clk);
  endtask

  task automatic wait_chan(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Background traffic on the status inputs
  bit             traffic_on = 1'b0;
  int unsigned    stat_sent = 0;
  int unsigned    stat_errors_sent = 0;
  int unsigned    overruns_sent = 0;
  int unsigned    wr_sent = 0;
  int unsigned    wr_errors_sent = 0;
  dsg_status_t    stat_last_sent;
  dsg_rd_info_t   rd_info_last_sent = '0;
  dsg_wr_status_t wr_last_sent;

  always @(posedge host_clk) begin
    stat_valid <= 1'b0;
    if (traffic_on && $urandom_range(15) == 0) begin
      stat_valid   <= 1'b1;
      stat         <= dsg_status_t'($urandom);
      stat_rd_info <= dsg_rd_info_t'($urandom);
    end
    if (stat_valid) begin
      stat_sent <= stat_sent + 1;
      stat_last_sent <= stat;
      rd_info_last_sent <= stat_rd_info;
      if (stat.error) stat_errors_sent <= stat_errors_sent + 1;
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      if (traffic_on) begin
        overrun_pulse <= 1'b1;
        @(posedge clk);
        overrun_pulse <= 1'b0;
        if (chan_xing_rst_n) overruns_sent++;
        repeat (64 + $urandom_range(64)) @(posedge clk);
      end
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      if (traffic_on) begin
        wr_status_valid <= 1'b1;
        wr_status       <= 5'($urandom);
        @(posedge clk);
        wr_status_valid <= 1'b0;
        if (chan_xing_rst_n) begin
          wr_sent++;
          wr_last_sent = wr_status;
          if (wr_status.refused | wr_status.bad_last | wr_status.gate_drop | wr_status.underrun)
            wr_errors_sent++;
        end
        repeat (64 + $urandom_range(96)) @(posedge clk);
      end
    end
  end

  // Register values after a host reset
  task automatic check_reset_values(input string label);
    logic [31:0] build_value;
    build_value = 32'(CFG.lanes) | (32'(CFG.taps) << 4) |
        (32'(CFG.lms == LMS_SIGN_SIGN) << 8) | (32'(CFG.engines) << 9) |
        (32'(CFG.slots) << 14) | (32'(CFG.results) << 17);
    expect_read(A_ID, 32'h4453_4701, label);
    expect_read(A_BUILD, build_value, label);
    expect_read(A_CTRL, 0, label);
    expect_read(A_ZONE_SEL, 0, label);
    expect_read(A_ZONE_STATUS, 0, label);
    expect_read(A_SM1, 0, label);
    expect_read(A_SM2, 0, label);
    expect_read(A_SM_LEN, 16, label);
    expect_read(A_INT_STATUS, 0, label);
    expect_read(A_INT_ENABLE, 0, label);
    expect_read(A_LAST_STATUS, 0, label);
    expect_read(A_RECORD_COUNT, 0, label);
    expect_read(A_ERROR_COUNT, 0, label);
    expect_read(A_OVERRUN_COUNT, 0, label);
    expect_read(A_WR_STATUS, 0, label);
    expect_read(A_WR_COUNT, 0, label);
    expect_read(A_READERS, 32'(CFG.readers), label);
    expect_read(A_LAST_READERS, 0, label);
    ctrl_shadow = '0;
    sm1_shadow = '0;
    sm2_shadow = '0;
    sm_len_shadow = 6'd16;
    for (int r = 0; r < int'(SRV_FORMAT_REGS); r++) begin
      expect_read(srv_format_addrs[r], srv_reset[r], label);
      srv_word_shadow[r] = srv_reset[r];
    end
    for (int a = 0; a < 10; a++) begin
      expect_read(A_SRV_STATUS + 12'(4 * a), 0, label);
    end
    if (srv_result !== '0 || srv_valid !== 1'b0) fail($sformatf("%s: servo result not 0", label));
    for (int t = 0; t < 16; t++) begin
      template_shadow[t] = 8'(TEMPLATE_HALF[t]);
      template_shadow[31-t] = 8'(TEMPLATE_HALF[t]);
    end
    for (int t = 0; t < 32; t++) begin
      expect_read(A_SRV_TEMPLATE + 12'(4 * t), 32'(template_shadow[t]), label);
    end
    for (int z = 0; z < ZONES; z++) begin
      step_shadow[z] = SRV_STEP_RESET;
      expect_read(A_SRV_STEP + 12'(4 * z), 32'(SRV_STEP_RESET), label);
    end
  endtask

  // Read, write and strobe behaviour of every register
  task automatic check_access(input string label);
    logic [31:0] data;
    logic [31:0] value;
    logic [11:0] unmapped[8];
    logic [31:0] refused_len[7];
    logic [31:0] accepted_len[3];

    // Read-only registers ignore writes
    apb_write(A_ID, 32'hFFFF_FFFF);
    expect_read(A_ID, 32'h4453_4701, label);
    apb_write(A_BUILD, 32'h0);
    apb_read(A_BUILD, data);
    if (data == 0) fail($sformatf("%s: BUILD written", label));
    apb_write(A_LAST_STATUS, 32'hFFFF_FFFF);
    apb_write(A_RECORD_COUNT, 32'hFFFF_FFFF);
    apb_write(A_WR_STATUS, 32'hFFFF_FFFF);
    apb_write(A_ZONE_STATUS, 32'hFFFF_FFFF);
    apb_write(A_READERS, 32'hFFFF_FFFF);
    apb_write(A_LAST_READERS, 32'hFFFF_FFFF);
    expect_read(A_READERS, 32'(CFG.readers), label);
    expect_read(A_LAST_READERS, 0, label);
    expect_read(A_LAST_STATUS, 0, label);
    expect_read(A_RECORD_COUNT, 0, label);
    expect_read(A_WR_STATUS, 0, label);

    // Read-write registers keep only their fields
    apb_write(A_CTRL, 32'hFFFF_FFFF);
    expect_read(A_CTRL, 32'h7, label);
    apb_write(A_CTRL, 32'hFFFF_FFF8, 4'b1110);
    expect_read(A_CTRL, 32'h7, {label, " CTRL with byte 0 off"});
    apb_write(A_CTRL, 32'h0000_0005, 4'b0001);
    expect_read(A_CTRL, 32'h5, label);
    ctrl_shadow = 3'h5;
    apb_write(A_INT_ENABLE, 32'hFFFF_FFFF);
    expect_read(A_INT_ENABLE, 32'h1FF, label);
    apb_write(A_INT_ENABLE, 32'h0);

    // Byte strobes on SM1 and SM2
    value = $urandom;
    apb_write(A_SM1, value);
    expect_read(A_SM1, value, label);
    for (int trial = 0; trial < 8; trial++) begin
      logic [31:0] next;
      logic [ 3:0] strb;
      next = $urandom;
      strb = 4'($urandom);
      apb_write(A_SM1, next, strb);
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) value[8*b+:8] = next[8*b+:8];
      end
      expect_read(A_SM1, value, {label, " SM1 strobes"});
    end
    sm1_shadow = value;
    sm2_shadow = $urandom;
    apb_write(A_SM2, sm2_shadow);
    expect_read(A_SM2, sm2_shadow, label);

    // Accept only mark lengths of 16, 24 and 32
    refused_len  = '{0, 5, 15, 17, 23, 33, 32'hFFFF_FF15};
    accepted_len = '{24, 32, 16};
    apb_write(A_SM_LEN, 16);
    foreach (refused_len[i]) begin
      apb(1'b1, A_SM_LEN, refused_len[i], 4'hF);
      if (!last_err) fail($sformatf("%s: SM_LEN %0d accepted", label, refused_len[i]));
      expect_read(A_SM_LEN, 16, $sformatf("%s SM_LEN %0d refused", label, refused_len[i]));
    end
    foreach (accepted_len[i]) begin
      apb_write(A_SM_LEN, 32'hFFFF_FF00 | accepted_len[i]);
      expect_read(A_SM_LEN, accepted_len[i], $sformatf("%s SM_LEN %0d", label, accepted_len[i]));
    end
    apb_write(A_SM_LEN, 5, 4'b1110);
    expect_read(A_SM_LEN, 16, {label, " SM_LEN byte 0 off"});
    apb_write(A_SM_LEN, 24);
    apb(1'b1, A_SM_LEN, 33, 4'hF);
    if (!last_err) fail($sformatf("%s: SM_LEN 33 accepted", label));
    expect_read(A_SM_LEN, 24, {label, " SM_LEN kept after a refusal"});
    sm_len_shadow = 6'd24;

    // Unmapped addresses answer PSLVERR and change nothing
    unmapped = '{12'h064, 12'h0A8, 12'h3FC, 12'h402, 12'h015, 12'h102, 12'h801, 12'hFFE};
    foreach (unmapped[i]) begin
      apb(1'b0, unmapped[i], '0, 4'h0);
      if (!last_err) fail($sformatf("%s: read of %h without PSLVERR", label, unmapped[i]));
      if (last_rdata !== 0)
        fail($sformatf("%s: read of %h returned %h", label, unmapped[i], last_rdata));
      apb(1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF);
      if (!last_err) fail($sformatf("%s: write to %h without PSLVERR", label, unmapped[i]));
    end
    expect_read(A_SM1, sm1_shadow, {label, " after unmapped writes"});
    expect_read(A_CTRL, 32'(ctrl_shadow), {label, " after unmapped writes"});
    expect_read(A_SM_LEN, 32'(sm_len_shadow), {label, " after unmapped writes"});
    $display("%s: access types, strobes and PSLVERR checked", label);
  endtask

  // Write one servo register with its whole word and check the answer
  task automatic srv_write(input logic [11:0] addr, input logic [31:0] data, input bit refuse,
                           input string label);
    logic [31:0] old_word;
    logic [31:0] new_word;
    apb_read(addr, old_word);
    apb(1'b1, addr, data, 4'hF);
    if (last_err !== refuse) begin
      fail($sformatf("%s: write of %h to %h answered PSLVERR %0d", label, data, addr, last_err));
    end
    apb_read(addr, new_word);
    if (refuse && new_word !== old_word) begin
      fail($sformatf("%s: refused write to %h changed %h to %h", label, addr, old_word, new_word));
    end
  endtask

  // Servo format, template and step registers: ranges, refusals and read-back
  task automatic check_servo_format(input string label);
    logic [31:0] word;
    logic [31:0] masks[SRV_FORMAT_REGS];
    int unsigned reach;
    int unsigned tol;
    int unsigned shortest;
    logic [31:0] old_word;
    masks = '{
        32'h7F3F_01FF,
        32'h3F1F_FFFF,
        32'h0000_0F1F,
        32'h0007_1F7F,
        32'h0000_FFFF,
        32'h0000_00FF,
        32'h0000_0FFF
    };

    // Fields out of range, each in an otherwise valid word
    srv_write(A_SRV_PRE, 32'h100C_001F, 1'b1, {label, " pre_len 31"});
    srv_write(A_SRV_PRE, 32'h100C_0101, 1'b1, {label, " pre_len 257"});
    srv_write(A_SRV_PRE, 32'h100B_0040, 1'b1, {label, " settle 11"});
    srv_write(A_SRV_PRE, 32'h040C_0040, 1'b1, {label, " dft_len 4"});
    srv_write(A_SRV_PRE, 32'h410C_0040, 1'b1, {label, " dft_len 65"});
    srv_write(A_SRV_PRE, 32'h0A0C_0040, 1'b1, {label, " dft_len 10"});
    srv_write(A_SRV_SAM, 32'h1807_00F4, 1'b1, {label, " sam_len 7"});
    srv_write(A_SRV_SAM, 32'h1811_00F4, 1'b1, {label, " sam_len 17"});
    srv_write(A_SRV_FIELDS, 32'h0000_0800, 1'b1, {label, " track_bits 0"});
    srv_write(A_SRV_FIELDS, 32'h0000_0819, 1'b1, {label, " track_bits 25"});
    srv_write(A_SRV_FIELDS, 32'h0000_0D10, 1'b1, {label, " wedge_bits 13"});
    srv_write(A_SRV_BURST, 32'h0002_040F, 1'b1, {label, " burst_len 15"});
    srv_write(A_SRV_BURST, 32'h0002_0441, 1'b1, {label, " burst_len 65"});
    srv_write(A_SRV_BURST, 32'h0000_0420, 1'b1, {label, " burst_edge 0"});
    srv_write(A_SRV_STEP + 12'h004, 32'h0000_0FFF, 1'b1, {label, " step 0x0FFF"});
    srv_write(A_SRV_STEP + 12'h07C, 32'h0000_4001, 1'b1, {label, " step 0x4001"});

    // A byte write whose merged field leaves the range is refused as well
    apb_read(A_SRV_PRE, old_word);
    apb(1'b1, A_SRV_PRE, 32'h0000_001F, 4'b0001);
    if (!last_err) fail($sformatf("%s: byte write of pre_len 31 without PSLVERR", label));
    expect_read(A_SRV_PRE, old_word, {label, " after a refused byte write"});

    // SRV_SAM at both sides of each edge of its rule, and SRV_WEAK
    if (srv_rules == 0) fail($sformatf("%s: no servo register cases loaded", label));
    for (int n = 0; n < int'(srv_rules); n++) begin
      srv_write(rule_addr[n], rule_data[n], rule_refuse[n], {label, " ", rule_label[n]});
      if (!rule_refuse[n]) begin
        for (int r = 0; r < int'(SRV_FORMAT_REGS); r++) begin
          if (srv_format_addrs[r] == rule_addr[n]) begin
            srv_word_shadow[r] = rule_data[n] & masks[r];
            expect_read(rule_addr[n], srv_word_shadow[r], {label, " ", rule_label[n]});
          end
        end
      end
    end

    // Random words in range, with bits outside the fields set
    for (int round = 0; round < 4; round++) begin
      word = 32'($urandom) & ~masks[0];
      word |= 32'($urandom_range(256, 32));
      word |= 32'($urandom_range(63, 12)) << 16;
      word |= 32'(4 * $urandom_range(16, 2)) << 24;
      srv_word_shadow[0] = word & masks[0];
      word = 32'($urandom) & ~masks[1];
      word |= 32'($urandom_range(65535));
      do begin
        word[27:24] = 4'($urandom_range(15));
        tol = $urandom_range(3);
        reach = (int'(word[27:24]) + 2) / 4;
        shortest = 2 * reach + 2 * tol + 1;
      end while (shortest > 16);
      word[20:16] = 5'($urandom_range(16, shortest < 8 ? 8 : shortest));
      word[29:28] = 2'(tol);
      srv_word_shadow[1] = word & masks[1];
      word = 32'($urandom) & ~masks[2];
      word |= 32'($urandom_range(24, 1));
      word |= 32'($urandom_range(12)) << 8;
      srv_word_shadow[2] = word & masks[2];
      word = 32'($urandom) & ~masks[3];
      word |= 32'($urandom_range(64, 16));
      word |= 32'($urandom_range(31)) << 8;
      word |= 32'($urandom_range(7, 1)) << 16;
      srv_word_shadow[3] = word & masks[3];
      srv_word_shadow[4] = 32'($urandom) & masks[4];
      srv_word_shadow[5] = 32'($urandom) & masks[5];
      srv_word_shadow[6] = 32'($urandom) & masks[6];
      for (int r = 0; r < int'(SRV_FORMAT_REGS); r++) begin
        apb_write(srv_format_addrs[r], srv_word_shadow[r] | (32'($urandom) & ~masks[r]));
        expect_read(srv_format_addrs[r], srv_word_shadow[r], {label, " servo format"});
      end
    end
    for (int t = 0; t < 32; t++) begin
      template_shadow[t] = 8'($urandom);
      apb_write(A_SRV_TEMPLATE + 12'(4 * t), {24'($urandom), template_shadow[t]});
      expect_read(A_SRV_TEMPLATE + 12'(4 * t), 32'(template_shadow[t]), {label, " template"});
    end
    for (int z = 0; z < ZONES; z++) begin
      step_shadow[z] = 16'($urandom_range(16'h4000, 16'h1000));
      apb_write(A_SRV_STEP + 12'(4 * z), {16'($urandom), step_shadow[z]});
      expect_read(A_SRV_STEP + 12'(4 * z), 32'(step_shadow[z]), {label, " step"});
    end
    $display("%s: servo format, template and steps written, refusals checked", label);
  endtask

  // Servo results from the channel side to the registers and the result port
  task automatic check_servo_results(input string label);
    logic [31:0] count_before;
    logic [31:0] data;
    logic [255:0] noise;
    dsg_srv_pkg::dsg_srv_result_t result;
    int waited;
    apb_write(A_INT_STATUS, 32'h180);
    apb_read(A_SRV_COUNT, count_before);
    for (int k = 0; k < 8; k++) begin
      noise = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      result = dsg_srv_pkg::dsg_srv_result_t'(noise[$bits(result)-1:0]);
      result.status = dsg_srv_pkg::dsg_srv_status_e'(k % 4);
      if (CFG.readers < 2) result.reader = 1'b0;

      // Send on the channel side once the crossing is free
      @(posedge clk);
      while (srv_res_busy) @(posedge clk);
      #1;
      srv_res = result;
      srv_res_send = 1'b1;
      @(posedge clk);
      #1;
      srv_res_send = 1'b0;
      srv_res = '0;

      // Presented for one host clock, stable afterwards
      waited = 0;
      while (!srv_valid && waited < 64) begin
        @(negedge host_clk);
        waited++;
      end
      if (!srv_valid) fail($sformatf("%s: servo result %0d never presented", label, k));
      if (srv_result !== result) begin
        fail($sformatf("%s: servo result %h, expected %h", label, srv_result, result));
      end
      @(negedge host_clk);
      if (srv_valid) fail($sformatf("%s: srv_valid high for two clocks", label));
      wait_host(3);
      if (srv_result !== result) fail($sformatf("%s: servo result changed", label));

      // Registers
      expect_read(A_SRV_STATUS, {15'd0, result.reader, result.valid, 5'd0, 3'(result.status)},
                  label);
      expect_read(A_SRV_SAM_POS, 32'(result.sam_pos), label);
      expect_read(A_SRV_TRACK, 32'(result.track), label);
      expect_read(A_SRV_WEDGE, 32'(result.wedge), label);
      for (int b = 0; b < 4; b++) begin
        expect_read(A_SRV_BURST_A + 12'(4 * b), 32'(result.burst[b]), label);
      end
      expect_read(A_SRV_AMP, 32'(result.amp), label);
      expect_read(A_SRV_COUNT, count_before + 32'(k + 1), label);
      apb_read(A_INT_STATUS, data);
      if (data[8:7] !== {result.status != dsg_srv_pkg::SRV_OK, 1'b1}) begin
        fail($sformatf("%s: INT_STATUS %h after servo status %0d", label, data, result.status));
      end
      apb_write(A_INT_STATUS, 32'h180);
      wait_chan(64);
    end
    $display("%s: eight servo results crossed and presented", label);
  endtask

  // Write every table word and read it back
  task automatic check_table(input string label);
    logic [31:0] data;
    for (int z = 0; z < ZONES; z++) begin
      fill_zone(z);
    end
    // Partial strobes on a few words
    for (int trial = 0; trial < 16; trial++) begin
      table_write($urandom_range(ZONES - 1), $urandom_range(ZONE_WORDS - 1), $urandom,
                  4'($urandom));
    end
    for (int trial = 0; trial < 16; trial++) begin
      two_write($urandom_range(ZONES - 1), $urandom_range(TWO_WORDS - 1), $urandom, 4'($urandom));
    end
    for (int z = 0; z < ZONES; z++) begin
      for (int w = 0; w < ZONE_WORDS; w++) begin
        apb_read(table_addr(z, w), data);
        if (data !== table_shadow[z][w]) begin
          fail($sformatf(
               "%s: zone %0d word %0d reads %h, expected %h", label, z, w, data, table_shadow[z][w]
               ));
        end
      end
      for (int w = 0; w < int'(TWO_WORDS); w++) begin
        apb_read(two_addr(z, w), data);
        if (data !== two_readback(z, w)) begin
          fail($sformatf(
               "%s: zone %0d word %0d reads %h, expected %h",
               label,
               z,
               16 + w,
               data,
               two_readback(
                   z, w
               )
               ));
        end
      end
    end
    $display("%s: zone table written and read back", label);
  endtask

  // Commit with the channel idle, compare the set, then repeat the same zone
  task automatic check_commit(input string label);
    int unsigned loads_before;
    int zone;
    zone = $urandom_range(ZONES - 1);
    chan_idle = 1'b1;
    loads_before = load_count;
    commit(5'(zone));
    wait_load(loads_before, label);
    compare_set(label, 5'(zone), table_shadow[zone], expect_glb());
    check_zone_status(5'(zone), 1'b1, 1'b0, label);
    for (int repeat_count = 0; repeat_count < 3; repeat_count++) begin
      logic [EPOCH_W-1:0] epoch_before;
      epoch_before = set.epoch;
      loads_before = load_count;
      commit(5'(zone));
      wait_load(loads_before, {label, " repeated"});
      if (set.epoch !== EPOCH_W'(epoch_before + 1'b1)) begin
        fail($sformatf("%s: repeated commit epoch %0d after %0d", label, set.epoch, epoch_before));
      end
      compare_set({label, " repeated"}, 5'(zone), table_shadow[zone], expect_glb());
    end
    check_zone_status(5'(zone), 1'b1, 1'b0, label);
    $display("%s: zone %0d committed four times, epoch now %0d", label, zone, set.epoch);
  endtask

  // Hold the channel busy, the set stays pending
  task automatic check_pending(input string label);
    int unsigned loads_before;
    int first_zone;
    int zone;
    dsg_set_t set_before;
    logic [EPOCH_W-1:0] epoch_before;
    first_zone = $urandom_range(ZONES - 1);
    zone = (first_zone + 1 + $urandom_range(ZONES - 2)) % ZONES;
    chan_idle = 1'b0;
    wait_chan(2);
    set_before   = set;
    epoch_before = set.epoch;
    loads_before = load_count;
    strict_epoch = 1'b0;
    commit(5'(first_zone));
    commit(5'(zone));
    wait_chan(300);
    if (load_count != loads_before) fail($sformatf("%s: set loaded while not idle", label));
    if (set !== set_before) fail($sformatf("%s: set changed while not idle", label));
    if (!zone_busy) fail($sformatf("%s: zone_busy low while a commit is pending", label));
    check_zone_status(set_before.zone_id, 1'b1, 1'b1, {label, " pending"});
    @(posedge clk);
    chan_idle <= 1'b1;
    wait_load(loads_before, label);
    if (zone_busy) fail($sformatf("%s: zone_busy high after the load", label));
    if (load_count != loads_before + 1)
      fail($sformatf("%s: %0d loads", label, load_count - loads_before));
    compare_set(label, 5'(zone), table_shadow[zone], expect_glb());
    if (set.epoch !== EPOCH_W'(epoch_before + 2)) begin
      fail($sformatf("%s: epoch %0d after two commits from %0d", label, set.epoch, epoch_before));
    end
    check_zone_status(5'(zone), 1'b1, 1'b0, label);
    strict_epoch = 1'b1;
    $display("%s: set held pending while busy, newer commit loaded when idle", label);
  endtask

  // Interrupts and counters with no reset in between
  task automatic check_counting(input string label);
    logic [31:0] data;
    int unsigned stat_base;
    int unsigned error_base;
    int unsigned overrun_base;
    int unsigned wr_base;
    int unsigned wr_error_base;

    apb_write(A_OVERRUN_COUNT, 0);
    apb_write(A_INT_STATUS, 32'h1FF);
    apb_write(A_INT_ENABLE, 32'h7F);
    wait_host(4);
    stat_base = stat_sent;
    error_base = stat_errors_sent;
    overrun_base = overruns_sent;
    wr_base = wr_sent;
    wr_error_base = wr_errors_sent;
    begin
      logic [31:0] rec_before;
      logic [31:0] err_before;
      logic [31:0] wr_before;
      logic [31:0] irq_check;
      apb_read(A_RECORD_COUNT, rec_before);
      apb_read(A_ERROR_COUNT, err_before);
      apb_read(A_WR_COUNT, wr_before);
      stat_base  = stat_sent;
      error_base = stat_errors_sent;
      traffic_on = 1'b1;
      wait_chan(3000);
      traffic_on = 1'b0;
      wait_chan(300);
      wait_host(40);
      expect_read(A_RECORD_COUNT, rec_before + (stat_sent - stat_base), {label, " records"});
      expect_read(A_ERROR_COUNT, err_before + (stat_errors_sent - error_base), {label, " errors"});
      expect_read(A_OVERRUN_COUNT, overruns_sent - overrun_base, {label, " overruns"});
      expect_read(A_WR_COUNT, wr_before + (wr_sent - wr_base), {label, " write sectors"});
      expect_read(A_LAST_STATUS, stat_last_sent, {label, " last status"});
      expect_read(A_LAST_READERS, readers_word(rd_info_last_sent), {label, " last readers"});
      expect_read(A_WR_STATUS, 32'(wr_last_sent), {label, " write status"});
      apb_read(A_INT_STATUS, irq_check);
      if (irq_check[0] !== 1'b1 || irq_check[1] !== (stat_errors_sent != error_base) ||
          irq_check[3:2] !== 2'b11 || irq_check[4] !== (wr_errors_sent != wr_error_base)) begin
        fail($sformatf("%s: INT_STATUS %h after traffic", label, irq_check));
      end
      if (!irq) fail($sformatf("%s: irq low with enabled status", label));
    end

    // Clear bit by bit and watch irq fall
    apb_write(A_INT_ENABLE, 32'h01);
    apb_write(A_INT_STATUS, 32'h7E);
    expect_read(A_INT_STATUS, 32'h01, {label, " W1C"});
    wait_host(2);
    if (!irq) fail($sformatf("%s: irq low with bit 0 set and enabled", label));
    apb_write(A_INT_STATUS, 32'h01, 4'b1110);
    expect_read(A_INT_STATUS, 32'h01, {label, " W1C with byte 0 off"});
    apb_write(A_INT_STATUS, 32'h01);
    wait_host(2);
    if (irq) fail($sformatf("%s: irq high after clear", label));
    expect_read(A_INT_STATUS, 0, {label, " cleared"});

    // Any write clears the overrun count
    apb_write(A_OVERRUN_COUNT, 32'h0, 4'b0000);
    expect_read(A_OVERRUN_COUNT, 0, {label, " overrun clear"});

    // A commit sets bit 5
    apb_write(A_INT_ENABLE, 32'h20);
    chan_idle = 1'b1;
    begin
      int unsigned loads_before;
      loads_before = load_count;
      commit(5'($urandom_range(ZONES - 1)));
      wait_load(loads_before, label);
    end
    wait_host(20);
    apb_read(A_INT_STATUS, data);
    if (data[5] !== 1'b1) fail($sformatf("%s: commit done not flagged", label));
    if (!irq) fail($sformatf("%s: irq low after commit done", label));
    apb_write(A_INT_STATUS, 32'h20);
    apb_write(A_INT_ENABLE, 32'h0);
    $display("%s: counters, last status and interrupts checked", label);
  endtask

  // Channel reset alone in mid-traffic
  task automatic check_chan_reset(input string label);
    int zone;
    int other;
    int unsigned loads_before;
    logic [EPOCH_W-1:0] epoch_before;
    logic [31:0] old_words[ZONE_WORDS];
    logic [31:0] new_words[ZONE_WORDS];
    logic [31:0] data;
    int first_waits;

    zone = $urandom_range(ZONES - 1);
    chan_idle = 1'b1;
    loads_before = load_count;
    commit(5'(zone));
    wait_load(loads_before, label);
    apb_write(A_INT_STATUS, 32'h7F);
    old_words  = table_shadow[zone];

    // A short channel reset pulse alone, the host sends the entry again
    traffic_on = 1'b1;
    wait_chan(200);
    epoch_before = set.epoch;
    loads_before = load_count;
    @(posedge clk);
    #(chan_half / 2);
    rst_n = 1'b0;
    #($urandom_range(chan_half, 100));
    rst_n = 1'b1;
    #1;
    if (set.valid) fail($sformatf("%s: set valid after a channel reset pulse", label));
    wait_load(loads_before, {label, " pulse"});
    if (set.epoch !== EPOCH_W'(epoch_before + 1'b1)) begin
      fail($sformatf("%s: resent epoch %0d after %0d", label, set.epoch, epoch_before));
    end
    compare_set({label, " resent after pulse"}, 5'(zone), old_words, expect_glb());
    check_zone_status(5'(zone), 1'b1, 1'b0, {label, " resent after pulse"});

    // Hold the channel in reset under traffic
    wait_chan(200);
    epoch_before = set.epoch;
    @(posedge clk);
    #(chan_half / 3);
    rst_n = 1'b0;
    #1;
    if (set.valid) fail($sformatf("%s: set valid during the channel reset", label));
    while (!host_chan_reset) @(posedge host_clk);

    // A ZONE_SEL write while the channel is in reset completes at once
    commit(5'(zone), 1'b1);
    apb_read(A_ZONE_STATUS, data);
    if (data[8] || !data[9]) fail($sformatf("%s: ZONE_STATUS %h in channel reset", label, data));
    rst_n = 1'b1;

    // Write the entry being copied in the first clock after the crossing returns
    for (int w = 0; w < ZONE_WORDS; w++) new_words[w] = $urandom & word_masks[w];
    loads_before = load_count;
    @(negedge host_chan_reset);
    for (int w = 0; w < ZONE_WORDS; w++) begin
      table_write(zone, w, new_words[w]);
      if (w == 0) first_waits = last_waits;
    end
    if (first_waits < 8) begin
      fail($sformatf("%s: write to the copied entry waited only %0d clocks", label, first_waits));
    end
    wait_load(loads_before, label);
    if (set.epoch !== EPOCH_W'(epoch_before + 1'b1)) begin
      fail($sformatf("%s: resent epoch %0d after %0d", label, set.epoch, epoch_before));
    end
    if (expect_entry(old_words, zone) == set.zone) begin
      compare_set({label, " resent old"}, 5'(zone), old_words, expect_glb());
    end else begin
      compare_set({label, " resent new"}, 5'(zone), new_words, expect_glb());
    end
    apb_read(A_INT_STATUS, data);
    if (data[6] !== 1'b1) fail($sformatf("%s: channel reset not flagged", label));
    expect_read(A_SM1, sm1_shadow, {label, " SM1 kept"});
    expect_read(A_CTRL, 32'(ctrl_shadow), {label, " CTRL kept"});

    // Commit the new words
    loads_before = load_count;
    commit(5'(zone));
    wait_load(loads_before, label);
    compare_set({label, " rewritten"}, 5'(zone), new_words, expect_glb());

    // Second reset, ZONE_SEL in the first clock after the crossing returns
    other = (zone + 1) % ZONES;
    @(posedge clk);
    rst_n = 1'b0;
    wait_chan(3);
    rst_n = 1'b1;
    while (!host_chan_reset) @(posedge host_clk);
    strict_epoch = 1'b0;
    loads_before = load_count;
    @(negedge host_chan_reset);
    commit(5'(other));
    wait_chan(400);
    wait_host(40);
    compare_set({label, " first-clock commit"}, 5'(other), table_shadow[other], expect_glb());
    check_zone_status(5'(other), 1'b1, 1'b0, label);
    traffic_on = 1'b0;
    wait_chan(300);
    strict_epoch = 1'b1;
    last_load_epoch = set.epoch;
    $display("%s: set dropped, resent with epoch %0d, copy held the entry write %0d clocks", label,
             set.epoch, first_waits);
  endtask

  // Host reset alone in mid-traffic
  task automatic check_host_reset(input string label);
    int unsigned loads_before;
    int zone;
    logic [31:0] data;

    zone = $urandom_range(ZONES - 1);
    chan_idle = 1'b1;
    loads_before = load_count;
    commit(5'(zone));
    wait_load(loads_before, label);
    apb_write(A_CTRL, 32'h3);
    apb_write(A_SM2, 32'h1234_5678);
    apb_write(A_INT_ENABLE, 32'h7F);
    traffic_on = 1'b1;
    wait_host(100);

    // Short host reset pulse
    @(posedge host_clk);
    #(host_half / 2);
    host_rst_n = 1'b0;
    #($urandom_range(2 * host_half, 200));
    host_rst_n = 1'b1;
    traffic_on = 1'b0;
    @(posedge host_core_rst_n);

    // Access in the first clock after the reset ends
    apb_read(A_ID, data);
    if (data !== 32'h4453_4701) fail($sformatf("%s: first access read %h", label, data));
    if (last_waits != 0) fail($sformatf("%s: first access waited %0d", label, last_waits));
    wait_chan(300);
    wait_host(20);
    if (set.valid) fail($sformatf("%s: set valid after the host reset", label));
    check_reset_values(label);
    if (irq) fail($sformatf("%s: irq after host reset", label));

    // Nothing is resent until software commits
    loads_before = load_count;
    wait_chan(500);
    if (load_count != loads_before || set.valid) begin
      fail($sformatf("%s: set loaded without a commit", label));
    end

    // The table keeps its contents, the next commit starts the epochs again
    for (int w = 0; w < ZONE_WORDS; w++) begin
      apb_read(table_addr(zone, w), data);
      if (data !== table_shadow[zone][w]) fail($sformatf("%s: table word %0d lost", label, w));
    end
    for (int w = 0; w < int'(TWO_WORDS); w++) begin
      apb_read(two_addr(zone, w), data);
      if (data !== two_readback(zone, w)) begin
        fail($sformatf("%s: table word %0d lost", label, 16 + w));
      end
    end
    strict_epoch = 1'b0;
    commit(5'(zone));
    wait_load(loads_before, label);
    compare_set({label, " after reset"}, 5'(zone), table_shadow[zone], expect_glb());
    if (set.epoch !== 1)
      fail($sformatf("%s: first epoch after host reset is %0d", label, set.epoch));
    strict_epoch = 1'b1;
    last_load_epoch = set.epoch;
    $display("%s: registers reset, set invalid until the next commit", label);
  endtask

  // Both resets, then an access in the first clock after release
  task automatic power_on(input string label);
    logic [31:0] data;
    rst_n = 1'b0;
    host_rst_n = 1'b0;
    #(20 * (chan_half + host_half));
    rst_n = 1'b1;
    host_rst_n = 1'b1;
    @(posedge host_core_rst_n);
    apb_read(A_ID, data);
    if (data !== 32'h4453_4701) fail($sformatf("%s: first access read %h", label, data));
    while (!host_xing_rst_n || !chan_xing_rst_n) @(posedge host_clk);
    wait_host(4);
    check_reset_values(label);
    last_load_epoch = '0;
  endtask

  // Servo reset values and register cases of the vector file
  task automatic load_servo_cases();
    string vec;
    string kind;
    string name;
    int fd;
    int found;
    logic [11:0] addr;
    logic [31:0] value;
    int refuse;
    int resets;
    int model_checks;
    resets = 0;
    model_checks = 0;
    if (!$value$plusargs("vec=%s", vec)) begin
      fail("no +vec=<dir> given");
      return;
    end
    fd = $fopen({vec, "/srv_regs.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", vec, "/srv_regs.txt"});
      return;
    end
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "reset") begin
        found = $fscanf(fd, "%h %h", addr, value);
        for (int r = 0; r < int'(SRV_FORMAT_REGS); r++) begin
          if (found == 2 && srv_format_addrs[r] == addr) begin
            srv_reset[r] = value;
            resets++;
          end
        end
      end else if (kind == "write" && srv_rules < SRV_RULE_MAX) begin
        found = $fscanf(fd, "%h %h %d %s", addr, value, refuse, name);
        if (found != 4) begin
          fail("bad write line in srv_regs.txt");
          break;
        end
        rule_addr[srv_rules]   = addr;
        rule_data[srv_rules]   = value;
        rule_refuse[srv_rules] = refuse != 0;
        rule_label[srv_rules]  = name;
        srv_rules++;
      end else if (kind == "two_mask") begin
        int word;
        found = $fscanf(fd, "%d %h", word, value);
        if (found != 2 || word < 0 || word >= int'(TWO_WORDS)) begin
          fail("bad two_mask line in srv_regs.txt");
          break;
        end
        if (value !== TWO_MASKS[word]) begin
          fail($sformatf(
               "register map packs word %0d into %h, the zone entry table gives %h",
               16 + word,
               value,
               TWO_MASKS[word]
               ));
        end
        model_checks++;
      end else if (kind == "readers" || kind == "last_readers") begin
        int lanes;
        logic [31:0] info;
        info = '0;
        if (kind == "readers") begin
          found = $fscanf(fd, "%d %h", lanes, value) + 1;
        end else begin
          found = $fscanf(fd, "%d %h %h", lanes, info, value);
        end
        if (found != 3) begin
          fail({"bad ", kind, " line in srv_regs.txt"});
          break;
        end
        if (lanes == int'(CFG.lanes)) begin
          logic [31:0] expected;
          expected = (kind == "readers") ? 32'(CFG.readers) :
              readers_word(dsg_rd_info_t'(info[$bits(dsg_rd_info_t)-1:0]));
          if (value !== expected) begin
            fail(
                $sformatf(
                "register map gives %s %h for %h, the bench expects %h", kind, value, info, expected
                ));
          end
          model_checks++;
        end
      end else begin
        fail({"bad line in srv_regs.txt: ", kind});
        break;
      end
    end
    $fclose(fd);
    if (resets != int'(SRV_FORMAT_REGS)) fail($sformatf("%0d servo reset values read", resets));
    if (model_checks != int'(TWO_WORDS) + 9) begin
      fail($sformatf("%0d two-reader register cases read", model_checks));
    end
    $display("tb_regs: %0d servo reset values and %0d servo register cases read", resets,
             srv_rules);
  endtask

  task automatic run_ratio(input int unsigned chan_ps, input int unsigned host_ps);
    string label;
    label = $sformatf("clk %0d ps, host_clk %0d ps", chan_ps, host_ps);
    chan_half = chan_ps / 2;
    host_half = host_ps / 2;
    $display("%s: start", label);
    power_on(label);
    check_access(label);
    check_table(label);
    check_servo_format(label);
    check_commit(label);
    check_servo_results(label);
    check_pending(label);
    check_counting(label);
    check_chan_reset(label);
    check_host_reset(label);
  endtask

  initial begin
    for (int w = 0; w < ZONE_WORDS; w++) begin
      word_masks[w] = '0;
    end
    for (int f = 0; f < FIELDS; f++) begin
      word_masks[FIELD_LIST[f][0]] |= 32'(((64'd1 << FIELD_LIST[f][2]) - 1) << FIELD_LIST[f][1]);
    end
    for (int z = 0; z < ZONES; z++) begin
      for (int w = 0; w < ZONE_WORDS; w++) begin
        table_shadow[z][w] = 'x;
      end
      for (int w = 0; w < int'(TWO_WORDS); w++) begin
        two_shadow[z][w] = 'x;
      end
    end
    load_servo_cases();
    $display("tb_regs: start");
    run_ratio(2222, 8000);
    run_ratio(8888, 2222);
    run_ratio(2222, 2222);
    run_ratio(3333, 5000);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_regs failed");
    end
    $finish;
  end

endmodule
