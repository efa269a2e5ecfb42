// Timing and gain loop bench for one build

module dsg_tim_agc_bench
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t    CFG     = DSG_LARGE,
    parameter string       NAME    = "large",
    parameter int unsigned SEED    = 1,
    parameter int unsigned SECTORS = 120
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int L = CFG.lanes;
  localparam int W = 32 / L;
  localparam int SETTLE = 10;
  localparam int MAX_MOVE = 63 * 4096;
  localparam real PI = 3.14159265358979;

  // Devices under test
  logic                                   rst_n;
  dsg_set_t                               set;
  logic                                   set_load;
  dsg_loop_ctl_t                          loop_ctl;
  logic                                   ta_active;
  logic                                   adc_valid;
  logic          [      L-1:0][ADC_W-1:0] adc_sample;
  logic                                   eq_valid;
  logic          [      L-1:0][ EQ_W-1:0] eq_sample;
  logic          [      L-1:0][ EQ_W-1:0] eq_level;
  logic          [      L-1:0][ERR_W-1:0] eq_err;
  logic          [      L-1:0]            eq_erasure;
  dsg_corr_t                              corr;
  logic          [PHASE_W-1:0]            fe_phase;
  logic          [ GAIN_W-1:0]            fe_gain;
  dsg_corr_t                              sec_corr;
  logic                                   fallback_start;
  logic                                   fallback;
  logic                                   sec_valid;
  logic          [      L-1:0][SMP_W-1:0] sec_sample;
  logic          [      L-1:0]            sec_erasure;
  logic          [ GAIN_W-1:0]            sec_gain;

  dsg_tone_corr #(
      .CFG(CFG)
  ) u_corr (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_valid (adc_valid),
      .adc_sample(adc_sample),
      .corr      (corr)
  );

  dsg_tim #(
      .CFG(CFG)
  ) u_tim (
      .clk       (clk),
      .rst_n     (rst_n),
      .set       (set),
      .set_load  (set_load),
      .loop_ctl  (loop_ctl),
      .ta_active (ta_active),
      .srv_hold  (1'b0),
      .corr      (corr),
      .eq_valid  (eq_valid),
      .eq_sample (eq_sample),
      .eq_level  (eq_level),
      .eq_err    (eq_err),
      .eq_erasure(eq_erasure),
      .fe_phase  (fe_phase)
  );

  dsg_agc #(
      .CFG(CFG)
  ) u_agc (
      .clk       (clk),
      .rst_n     (rst_n),
      .set       (set),
      .set_load  (set_load),
      .loop_ctl  (loop_ctl),
      .ta_active (ta_active),
      .srv_hold  (1'b0),
      .corr      (corr),
      .eq_valid  (eq_valid),
      .eq_level  (eq_level),
      .eq_err    (eq_err),
      .eq_erasure(eq_erasure),
      .fe_gain   (fe_gain)
  );

  dsg_agc_sec #(
      .CFG(CFG)
  ) u_agc_sec (
      .clk           (clk),
      .rst_n         (rst_n),
      .set           (set),
      .set_load      (set_load),
      .loop_ctl      (loop_ctl),
      .ta_active     (ta_active),
      .srv_hold      (1'b0),
      .corr          (sec_corr),
      .fallback_start(fallback_start),
      .fallback      (fallback),
      .dfe_valid     (sec_valid),
      .sec_sample    (sec_sample),
      .sec_erasure   (sec_erasure),
      .eq_valid      (eq_valid),
      .sec_gain      (sec_gain)
  );

  // Tables of the acquisition chapter, from real arithmetic
  int log_table [ 64];
  int atan_table[256];

  function automatic int round_real(real v);
    return (v >= 0.0) ? int'($floor(v + 0.5)) : -int'($floor(-v + 0.5));
  endfunction

  function automatic int log_code(int x);
    int e;
    int f;
    e = 0;
    for (int b = 0; b < 16; b++) if ((x >> b) & 1) e = b;
    f = (e >= 6) ? (x >> (e - 6)) - 64 : (x << (6 - e)) - 64;
    return 128 * e + log_table[f];
  endfunction

  function automatic int phi(int x, int y);
    int ax;
    int ay;
    int u;
    int v;
    int k;
    bit same;
    ax   = (x < 0) ? -x : x;
    ay   = (y < 0) ? -y : y;
    same = (x > 0 && y >= 0) || (x < 0 && y <= 0);
    u    = same ? ax : ay;
    v    = same ? ay : ax;
    if (u == 0 || v == 0) return 0;
    k = log_code(u) - log_code(v);
    if (k < 0) k = -k;
    k = (k + 2) >> 2;
    if (k > 255) k = 255;
    if (log_code(v) < log_code(u)) return atan_table[k];
    return (128 - atan_table[k]) % 128;
  endfunction

  // Extra start wait of a two-reader zone, in whole clocks
  function automatic int start_wait(dsg_zone_t zone);
    if (CFG.readers < 2 || !zone.two_reader) return 0;
    return (int'(zone.rd_delay) + L - 1) / L;
  endfunction

  function automatic int magnitude(int v);
    return (v < 0) ? -v : v;
  endfunction

  function automatic int clamp(int v, int lo, int hi);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic int sext(int v, int bits);
    int m;
    m = 1 << (bits - 1);
    v = v & ((1 << bits) - 1);
    return (v >= m) ? v - (1 << bits) : v;
  endfunction

  // Model state, one clock behind the inputs it has seen
  bit m_gate_q;
  bit m_started;
  int m_gear;
  int m_port_x        [  L];
  bit m_port_v;
  int m_hist_i        [  W];
  int m_hist_q        [  W];
  int m_hist_a        [  W];
  bit m_hist_v        [  W];
  int m_hist_g        [W+1];
  int m_win_i;
  int m_win_q;
  int m_win_s;
  bit m_win_v;
  int m_old_i;
  int m_old_q;
  int m_guard;
  bit m_corr_v;
  bit m_corr_t;
  bit m_corr_w;
  int m_corr_i;
  int m_corr_q;
  int m_zone_tgt_x;
  int m_zone_tgt_y;
  int m_zone_fir_x;
  int m_zone_fir_y;
  int m_fold_meas_x;
  int m_fold_meas_y;
  int m_fold_tgt_x;
  int m_fold_tgt_y;
  int m_phi_meas;
  int m_phi_tgt;
  int m_fold_fir_x;
  int m_fold_fir_y;
  int m_phi_fir;
  int m_phi_ref;
  bit m_start_q;
  bit m_start_qq;
  int m_ted_y         [  L];
  int m_ted_r         [  L];
  int m_ted_m         [  L];
  int m_prev_y;
  int m_prev_r;
  int m_prev_m;
  bit m_en1;
  bit m_trk1;
  int m_prod          [  L];
  bit m_en2;
  bit m_trk2;
  int m_ted;
  bit m_en3;
  bit m_trk3;
  int m_phase;
  int m_freq;
  int m_saved_phase;
  int m_saved_freq;
  int m_mx;
  int m_mn;
  int m_mag;
  int m_gstep;
  int m_lane_err      [  L];
  bit m_gen1;
  bit m_gtrk1;
  int m_esum;
  bit m_gen2;
  bit m_gtrk2;
  int m_gain;
  int m_saved_gain;
  int s_mx;
  int s_mn;
  int s_mag;
  int s_gstep;
  bit s_stp_q;
  bit s_stp_qq;
  int s_own           [  4] [L];
  bit s_own_mark      [  4] [L];
  int s_amp_err       [  L];
  bit s_en1;
  int s_asum;
  bit s_en2;
  int s_shift;
  int s_gain;
  int s_saved_gain;

  // Coverage of the rules under test
  int saw_gain_top;
  int saw_gain_bottom;
  int saw_clamp;
  int saw_trk_update;
  int saw_acq_update;
  int saw_restore;
  int saw_set_load;
  int saw_step;
  int saw_wait;
  int saw_sec_update;
  int saw_sec_step;
  int saw_sec_skip;
  int checked;

  task automatic model_reset();
    m_gate_q = 0;
    m_started = 0;
    m_gear = 0;
    m_port_v = 0;
    m_win_i = 0;
    m_win_q = 0;
    m_win_s = 0;
    m_win_v = 0;
    m_old_i = 0;
    m_old_q = 0;
    m_guard = 0;
    m_corr_v = 0;
    m_corr_t = 0;
    m_corr_w = 0;
    m_corr_i = 0;
    m_corr_q = 0;
    m_fold_meas_x = 0;
    m_fold_meas_y = 0;
    m_fold_tgt_x = 0;
    m_fold_tgt_y = 0;
    m_phi_meas = 0;
    m_phi_tgt = 0;
    m_fold_fir_x = 0;
    m_fold_fir_y = 0;
    m_zone_tgt_x = 0;
    m_zone_tgt_y = 0;
    m_zone_fir_x = 0;
    m_zone_fir_y = 0;
    m_phi_fir = 0;
    m_phi_ref = 0;
    m_start_q = 0;
    m_start_qq = 0;
    m_prev_y = 0;
    m_prev_r = 0;
    m_prev_m = 0;
    m_en1 = 0;
    m_trk1 = 0;
    m_en2 = 0;
    m_trk2 = 0;
    m_ted = 0;
    m_en3 = 0;
    m_trk3 = 0;
    m_phase = 0;
    m_freq = 0;
    m_saved_phase = 0;
    m_saved_freq = 0;
    m_mx = 0;
    m_mn = 0;
    m_mag = 0;
    m_gstep = 0;
    m_gen1 = 0;
    m_gtrk1 = 0;
    m_esum = 0;
    m_gen2 = 0;
    m_gtrk2 = 0;
    m_gain = 0;
    m_saved_gain = 0;
    s_mx = 0;
    s_mn = 0;
    s_mag = 0;
    s_gstep = 0;
    s_stp_q = 0;
    s_stp_qq = 0;
    s_en1 = 0;
    s_asum = 0;
    s_en2 = 0;
    s_shift = 0;
    s_gain = 0;
    s_saved_gain = 0;
    for (int k = 0; k < 4; k++) begin
      for (int l = 0; l < L; l++) begin
        s_own[k][l] = 0;
        s_own_mark[k][l] = 0;
      end
    end
    for (int l = 0; l < L; l++) begin
      m_port_x[l] = 0;
      m_ted_y[l] = 0;
      m_ted_r[l] = 0;
      m_ted_m[l] = 0;
      m_prod[l] = 0;
      m_lane_err[l] = 0;
      s_amp_err[l] = 0;
    end
    for (int w = 0; w < W; w++) begin
      m_hist_i[w] = 0;
      m_hist_q[w] = 0;
      m_hist_a[w] = 0;
      m_hist_v[w] = 0;
    end
    for (int w = 0; w <= W; w++) m_hist_g[w] = 0;
  endtask

  // Compare the outputs of clock t, then advance the model with the inputs of clock t
  always @(negedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bit flush;
      bit gate_rise;
      bit run;
      bit en;
      int part_i;
      int part_q;
      int part_a;
      int part_g;
      int sum_i;
      int sum_q;
      int sum_a;
      bit sum_v;
      int step;
      int kp;
      int ki;
      int p;
      int delta;
      int ted_sum;
      int gdelta;
      int gsum;
      int shift;
      int ax;
      int ay;
      int phase_diff;
      int t_x;
      int t_y;
      bit two;
      int asum;

      // Outputs of this clock
      checked++;
      if (corr.valid !== m_corr_v || corr.tone !== m_corr_t || corr.whole !== m_corr_w || $signed(
              corr.in_phase
          ) != m_corr_i || $signed(
              corr.quadrature
          ) != m_corr_q) begin
        errors++;
        if (errors < 10) begin
          $display("%s: FAIL corr %0d %0d %0d %0d %0d, model %0d %0d %0d %0d %0d", NAME,
                   corr.valid, corr.tone, corr.whole, $signed(corr.in_phase),
                   $signed(corr.quadrature), m_corr_v, m_corr_t, m_corr_w, m_corr_i, m_corr_q);
        end
      end
      if (int'(fe_phase) != (m_phase >> 12)) begin
        errors++;
        if (errors < 10)
          $display("%s: FAIL fe_phase %0d, model %0d", NAME, fe_phase, m_phase >> 12);
      end
      if (int'(fe_gain) != (m_gain >> 12)) begin
        errors++;
        if (errors < 10) $display("%s: FAIL fe_gain %0d, model %0d", NAME, fe_gain, m_gain >> 12);
      end
      if (int'(sec_gain) != (s_gain >> 12)) begin
        errors++;
        if (errors < 10) $display("%s: FAIL sec_gain %0d, model %0d", NAME, sec_gain, s_gain >> 12);
      end
      if (fe_gain == 8'd255) saw_gain_top++;
      if (fe_gain == 8'd0) saw_gain_bottom++;

      // Loop control copies
      flush = set_load || loop_ctl.restore;
      gate_rise = loop_ctl.gate && !m_gate_q;
      run = loop_ctl.gate && m_started;
      en = eq_valid && loop_ctl.gate && m_started && (m_gear >= SETTLE + start_wait(set.zone)) &&
          !loop_ctl.hold && !ta_active;
      if (eq_valid && loop_ctl.gate && m_started && !loop_ctl.hold && !ta_active
          && m_gear >= SETTLE && m_gear < SETTLE + start_wait(
              set.zone
          ))
        saw_wait++;
      two = (CFG.readers > 1) && set.zone.two_reader;

      // Phase step of this clock
      phase_diff = sext(m_phi_ref - m_phi_meas, 7);
      step = (phase_diff == -64) ? -63 : phase_diff;

      // Phase accumulator
      kp = m_trk3 ? int'(set.zone.tim_kp_trk) : int'(set.zone.tim_kp_acq);
      ki = m_trk3 ? int'(set.zone.tim_ki_trk) : int'(set.zone.tim_ki_acq);
      p = (m_ted * 256) >>> kp;
      if (set_load) begin
        delta = clamp(sext(0 - m_phase, 19), -MAX_MOVE, MAX_MOVE);
        m_freq = $signed(set.zone.tim_freq);
        m_saved_phase = 0;
        m_saved_freq = $signed(set.zone.tim_freq);
        saw_set_load++;
      end else if (loop_ctl.restore) begin
        delta  = clamp(sext(m_saved_phase - m_phase, 19), -MAX_MOVE, MAX_MOVE);
        m_freq = m_saved_freq;
        saw_restore++;
      end else begin
        delta = (run ? m_freq : 0) + (m_en3 ? p : 0) + (m_start_q ? step * 4096 : 0);
        if (delta != clamp(delta, -MAX_MOVE, MAX_MOVE)) saw_clamp++;
        delta = clamp(delta, -MAX_MOVE, MAX_MOVE);
        if (m_start_q) saw_step++;
        if (gate_rise) begin
          m_saved_phase = m_phase;
          m_saved_freq  = m_freq;
        end
        if (m_en3) begin
          m_freq = clamp(
            m_freq + ((m_ted + ((ki == 0) ? 0 : (1 <<< (ki - 1)) - (m_ted < 0 ? 1 : 0))) >>> ki),
            -32768,
            32767
          );
          if (m_trk3) saw_trk_update++;
          else saw_acq_update++;
        end
      end
      m_phase = (m_phase + delta) & ((1 << 19) - 1);

      // Gain accumulator
      shift   = m_gtrk2 ? int'(set.zone.agc_trk) : int'(set.zone.agc_acq);
      gdelta  = (m_esum * 256) >>> shift;
      if (set_load) begin
        m_gain = int'(set.zone.gain_init) * 4096;
        m_saved_gain = m_gain;
      end else if (loop_ctl.restore) begin
        m_gain = m_saved_gain;
      end else begin
        gsum = m_gain - (m_gen2 ? gdelta : 0) + (m_start_qq ? m_gstep * 4096 : 0);
        if (gate_rise) m_saved_gain = m_gain;
        m_gain = clamp(gsum, 0, (1 << 20) - 1);
      end

      // Secondary gain accumulator
      if (set_load) begin
        s_gain = int'(set.zone.sec_gain_init) * 4096;
        s_saved_gain = s_gain;
      end else if (loop_ctl.restore) begin
        s_gain = s_saved_gain;
      end else begin
        gsum = s_gain - (s_en2 ? ((s_asum * 256) >>> s_shift) : 0) +
            (s_stp_qq ? s_gstep * 4096 : 0);
        if (gate_rise) s_saved_gain = s_gain;
        if (s_en2) saw_sec_update++;
        if (s_stp_qq) saw_sec_step++;
        s_gain = clamp(gsum, 0, (1 << 20) - 1);
      end

      // Secondary amplitude pipeline on the samples of four clocks before
      s_en2 = s_en1 && !flush;
      s_shift = int'(set.zone.sec_agc_shift);
      asum = 0;
      for (int l = 0; l < L; l++) asum += s_amp_err[l];
      s_asum = asum;
      s_en1  = en && two && !fallback && !flush;
      for (int l = 0; l < L; l++) begin
        int size;
        size = (s_own[3][l] < 0) ? -s_own[3][l] : s_own[3][l];
        s_amp_err[l] = s_own_mark[3][l] ? 0 : size - int'(set.zone.sec_amp_target);
        for (int k = 3; k > 0; k--) begin
          s_own[k][l] = s_own[k-1][l];
          s_own_mark[k][l] = s_own_mark[k-1][l];
        end
        s_own[0][l] = $signed(sec_sample[l]);
        s_own_mark[0][l] = sec_erasure[l];
      end

      // Secondary step pipeline
      s_gstep = (s_mag == 0) ? 0 : (1025 - log_code((s_mag > 65535) ? 65535 : s_mag) + 2) >>> 2;
      s_mag = (s_mx - (s_mx >> 3) + (s_mn >> 1) > s_mx) ? s_mx - (s_mx >> 3) + (s_mn >> 1) : s_mx;
      ax = ($signed(sec_corr.in_phase) < 0) ? -$signed(sec_corr.in_phase) :
          $signed(sec_corr.in_phase);
      ay = ($signed(sec_corr.quadrature) < 0) ? -$signed(sec_corr.quadrature) :
          $signed(sec_corr.quadrature);
      s_mx = (ax >= ay) ? ax : ay;
      s_mn = (ax >= ay) ? ay : ax;
      s_stp_qq = s_stp_q;
      s_stp_q = loop_ctl.start && two && !fallback_start;
      if (loop_ctl.start && two && fallback_start) saw_sec_skip++;

      // Gain error pipeline
      m_gen2  = m_gen1 && !flush;
      m_gtrk2 = m_gtrk1;
      m_esum  = 0;
      for (int l = 0; l < L; l++) m_esum += m_lane_err[l];
      m_gen1  = en && !flush;
      m_gtrk1 = m_gear >= int'(set.zone.agc_gear);
      for (int l = 0; l < L; l++) begin
        int level;
        int err;
        level = $signed(eq_level[l]);
        err = $signed(eq_err[l]);
        m_lane_err[l] = eq_erasure[l] ? 0 : (level > 0) ? err : (level < 0) ? -err : 0;
      end

      // Gain step pipeline
      m_gstep = (m_mag == 0) ? 0 : (1025 - log_code((m_mag > 65535) ? 65535 : m_mag) + 2) >>> 2;
      m_mag = (m_mx - (m_mx >> 3) + (m_mn >> 1) > m_mx) ? m_mx - (m_mx >> 3) + (m_mn >> 1) : m_mx;
      ax = (m_corr_i < 0) ? -m_corr_i : m_corr_i;
      ay = (m_corr_q < 0) ? -m_corr_q : m_corr_q;
      m_mx = (ax >= ay) ? ax : ay;
      m_mn = (ax >= ay) ? ay : ax;
      m_start_qq = m_start_q;

      // Detector pipeline
      m_en3 = m_en2 && !flush;
      m_trk3 = m_trk2;
      ted_sum = 0;
      for (int l = 0; l < L; l++) ted_sum += m_prod[l];
      m_ted  = ted_sum;
      m_en2  = m_en1 && !flush;
      m_trk2 = m_trk1;
      for (int l = 0; l < L; l++) begin
        int y_prev;
        int r_prev;
        int m_prev;
        y_prev = (l == 0) ? m_prev_y : m_ted_y[l-1];
        r_prev = (l == 0) ? m_prev_r : m_ted_r[l-1];
        m_prev = (l == 0) ? m_prev_m : m_ted_m[l-1];
        m_prod[l] = (m_ted_m[l] || m_prev) ? 0 : m_ted_y[l] * r_prev - y_prev * m_ted_r[l];
      end
      m_en1 = en && !flush;
      if (eq_valid) begin
        m_prev_y = m_ted_y[L-1];
        m_prev_r = m_ted_r[L-1];
        m_prev_m = m_ted_m[L-1];
        m_trk1   = m_gear >= int'(set.zone.tim_gear);
        for (int l = 0; l < L; l++) begin
          m_ted_y[l] = $signed(eq_sample[l]);
          m_ted_r[l] = $signed(eq_sample[l]) - $signed(eq_err[l]);
          m_ted_m[l] = eq_erasure[l];
        end
      end

      // Phase step pipeline
      m_phi_ref = (m_phi_tgt - m_phi_fir) & 127;
      m_phi_fir = phi(m_fold_fir_x, m_fold_fir_y);
      m_phi_meas = phi(m_fold_meas_x, m_fold_meas_y);
      m_phi_tgt = phi(m_fold_tgt_x, m_fold_tgt_y);
      m_fold_meas_x = m_corr_i;
      m_fold_meas_y = m_corr_q;
      m_fold_tgt_x = m_zone_tgt_x;
      m_fold_tgt_y = m_zone_tgt_y;
      m_fold_fir_x = m_zone_fir_x;
      m_fold_fir_y = m_zone_fir_y;
      t_x = $signed(set.zone.target_g0) - $signed(set.zone.target_g1) - $signed(set.zone.target_g2);
      t_y = $signed(set.zone.target_g2) - $signed(set.zone.target_g0) - $signed(set.zone.target_g1);
      m_zone_tgt_x = t_x;
      m_zone_tgt_y = t_y;
      m_zone_fir_x = 0;
      m_zone_fir_y = 0;
      for (int n = 0; n < CFG.taps; n++) begin
        int tap;
        tap = $signed(set.zone.tap_init[n]);
        case (n % 4)
          0: m_zone_fir_x += tap;
          1: m_zone_fir_y -= tap;
          2: m_zone_fir_x -= tap;
          default: m_zone_fir_y += tap;
        endcase
      end
      m_start_q = loop_ctl.start;

      // Correlator
      m_corr_v = m_win_v;
      m_corr_t = m_win_v && (m_win_s >= 64)
                 && (4 * ((m_win_i < 0 ? -m_win_i : m_win_i) + (m_win_q < 0 ? -m_win_q : m_win_q))
                     >= 3 * m_win_s);
      m_corr_w = m_win_v &&
          (2 * (magnitude(W * m_old_i - m_win_i) + magnitude(W * m_old_q - m_win_q)) <= m_win_s) &&
          (64 * m_guard >= 3 * m_win_s);
      m_corr_i = m_win_i;
      m_corr_q = m_win_q;
      sum_i = 0;
      sum_q = 0;
      sum_a = 0;
      sum_v = 1;
      for (int w = 0; w < W; w++) begin
        sum_i += m_hist_i[w];
        sum_q += m_hist_q[w];
        sum_a += m_hist_a[w];
        sum_v &= m_hist_v[w];
      end
      m_win_i = sum_i;
      m_win_q = sum_q;
      m_win_s = sum_a;
      m_win_v = sum_v;
      m_old_i = m_hist_i[W-1];
      m_old_q = m_hist_q[W-1];
      m_guard = m_hist_g[W];
      part_i  = 0;
      part_q  = 0;
      part_a  = 0;
      part_g  = 0;
      for (int l = 0; l < L; l++) begin
        case (l % 4)
          0: part_i += m_port_x[l];
          1: part_q -= m_port_x[l];
          2: part_i -= m_port_x[l];
          default: part_q += m_port_x[l];
        endcase
        part_a += (m_port_x[l] < 0) ? -m_port_x[l] : m_port_x[l];
        if (l >= L - 4) part_g += (m_port_x[l] < 0) ? -m_port_x[l] : m_port_x[l];
      end
      for (int w = W - 1; w > 0; w--) begin
        m_hist_i[w] = m_hist_i[w-1];
        m_hist_q[w] = m_hist_q[w-1];
        m_hist_a[w] = m_hist_a[w-1];
        m_hist_v[w] = m_hist_v[w-1];
      end
      for (int w = W; w > 0; w--) m_hist_g[w] = m_hist_g[w-1];
      m_hist_i[0] = part_i;
      m_hist_q[0] = part_q;
      m_hist_a[0] = part_a;
      m_hist_v[0] = m_port_v;
      m_hist_g[0] = part_g;
      for (int l = 0; l < L; l++) m_port_x[l] = $signed(adc_sample[l]);
      m_port_v = adc_valid;

      // Loop control copies
      m_gate_q = loop_ctl.gate;
      m_started = loop_ctl.gate && (m_started || loop_ctl.start);
      m_gear = loop_ctl.start ? 1 : (m_gear < 65535 ? m_gear + 1 : m_gear);
    end
  end

  // Phase code never moves by half a bit or more
  logic [PHASE_W-1:0] last_phase;
  always @(posedge clk) begin
    last_phase <= fe_phase;
    if (rst_n && (7'(fe_phase - last_phase) == 7'h40)) begin
      errors++;
      $display("%s: FAIL fe_phase moved by 64 codes", NAME);
    end
  end

  // Stimulus
  int  rng;
  real tone_amp;
  real tone_theta;
  real noise;
  int  tone_index;

  function automatic int next_random();
    rng = rng * 1103515245 + 12345;
    return (rng >>> 8) & 32'h00ff_ffff;
  endfunction

  function automatic int pick(int lo, int hi);
    return lo + next_random() % (hi - lo + 1);
  endfunction

  // Apply a new zone set only with set_load, as the register block does
  dsg_set_t next_set;

  // eq_valid of the next four clocks, which the secondary's dfe_valid leads
  bit       valid_ahead[4];

  task automatic drive_clock(bit gate, bit start, bit restore, bit load);
    @(posedge clk);
    loop_ctl.gate <= gate;
    loop_ctl.start <= start;
    loop_ctl.restore <= restore;
    loop_ctl.locked <= 1'b0;
    loop_ctl.data_field <= 1'b0;
    loop_ctl.hold <= gate && (pick(0, 99) < 4);
    ta_active <= gate && (pick(0, 99) < 3);
    set_load <= load;
    if (load) set <= next_set;

    // Fallback register of the reader control, set after a fallback start
    fallback <= loop_ctl.gate && !set_load && (fallback || fallback_start);
    fallback_start <= start && (pick(0, 99) < 25);
    adc_valid <= pick(0, 99) < 98;
    for (int l = 0; l < L; l++) begin
      real x;
      x = tone_amp * $cos(PI / 2.0 * (tone_index + l) + tone_theta) +
          noise * (pick(0, 1000) - 500) / 500.0;
      adc_sample[l] <= ADC_W'(clamp(round_real(x), -32, 31));
    end
    tone_index += L;
    eq_valid <= valid_ahead[0];
    for (int k = 0; k < 3; k++) valid_ahead[k] = valid_ahead[k+1];
    valid_ahead[3] = pick(0, 99) < 97;
    sec_valid <= valid_ahead[3];

    // Secondary corrected samples and correlator
    for (int l = 0; l < L; l++) begin
      int size;
      size = int'(next_set.zone.sec_amp_target) + pick(-20, 20);
      sec_sample[l]  <= SMP_W'(clamp(pick(0, 1) ? size : -size, -128, 127));
      sec_erasure[l] <= pick(0, 99) < 5;
    end
    sec_corr.valid <= pick(0, 9) != 0;
    sec_corr.tone <= pick(0, 9) != 0;
    sec_corr.in_phase <= 16'(pick(0, 9) == 0 ? 0 : pick(-3000, 3000));
    sec_corr.quadrature <= 16'(pick(0, 9) == 0 ? 0 : pick(-3000, 3000));
    for (int l = 0; l < L; l++) begin
      int level;
      int y;
      level = 16 * pick(-2, 2);
      y = clamp(level + pick(-9, 9), -64, 63);
      eq_level[l] <= EQ_W'(level);
      eq_sample[l] <= EQ_W'(y);
      eq_err[l] <= ERR_W'(y - level);
      eq_erasure[l] <= pick(0, 99) < 5;
    end
  endtask


  task automatic random_zone(bit wide_gains);
    next_set = '0;
    next_set.valid = 1'b1;
    next_set.zone.target_g0 = TGT_W'(pick(2, 12));
    next_set.zone.target_g1 = TGT_W'(pick(8, 20));
    next_set.zone.target_g2 = TGT_W'(pick(2, 12));
    next_set.zone.preamble_len = 10'd200;
    next_set.zone.gain_init = GAIN_W'(pick(0, 255));
    next_set.zone.agc_acq = SHIFT_W'(wide_gains ? pick(0, 3) : pick(4, 10));
    next_set.zone.agc_trk = SHIFT_W'(wide_gains ? pick(0, 6) : pick(6, 12));
    next_set.zone.agc_gear = GEAR_W'(pick(0, 60));
    next_set.zone.tim_kp_acq = SHIFT_W'(wide_gains ? pick(0, 2) : pick(8, 12));
    next_set.zone.tim_kp_trk = SHIFT_W'(wide_gains ? pick(0, 2) : pick(6, 15));
    next_set.zone.tim_ki_acq = SHIFT_W'(pick(0, 10));
    next_set.zone.tim_ki_trk = SHIFT_W'(pick(4, 15));
    next_set.zone.tim_gear = GEAR_W'(pick(0, 60));
    next_set.zone.tim_freq = FREQ_W'(pick(-3000, 3000));
    for (int n = 0; n < MAX_TAPS; n++) begin
      next_set.zone.tap_init[n] = TAP_W'(pick(-200, 200));
    end
    next_set.zone.two_reader = pick(0, 1) == 1;
    next_set.zone.rd_delay = RD_DELAY_W'(pick(0, 15));
    next_set.zone.sec_gain_init = GAIN_W'(pick(0, 255));
    next_set.zone.sec_amp_target = 8'(pick(10, 90));
    next_set.zone.sec_agc_shift = SHIFT_W'(wide_gains ? pick(0, 3) : pick(4, 10));
  endtask

  // Step accuracy against the ideal tone, checked from the codes alone
  int step_checks;

  task automatic check_steps(real amp, real theta, bit erased);
    int  phase_before;
    int  phase_after;
    int  gain_before;
    int  gain_after;
    int  target_code;
    real residual;
    real expected_gain;
    int  sample_i;
    int  sample_q;
    random_zone(1'b0);
    next_set.zone.target_g0 = 6'sd8;
    next_set.zone.target_g1 = 6'sd16;
    next_set.zone.target_g2 = 6'sd8;
    next_set.zone.tim_freq = '0;
    next_set.zone.gain_init = 8'd128;
    next_set.zone.tap_init = '0;
    next_set.zone.tap_init[CFG.taps/2-1] = TAP_W'(256);
    tone_amp = erased ? 0.0 : amp;
    tone_theta = theta;
    noise = 0.0;
    drive_clock(1'b0, 1'b0, 1'b0, 1'b1);

    // Begin the tone after an erased gap one clock before the start's window
    for (int k = 0; k < 15; k++) begin
      if (k == 10 - W) tone_amp = amp;
      drive_clock(k >= 12, 1'b0, 1'b0, 1'b0);

      // Expect corr.whole low while the window or the four samples before it hold the gap
      if (erased && k >= 12) begin
        @(negedge clk);
        if (corr.whole !== (k == 14 && corr.valid)) begin
          errors++;
          $display("%s: FAIL corr.whole %0d in the clock %0d before the start (valid %0d)", NAME,
                   corr.whole, 15 - k, corr.valid);
        end
      end
    end
    drive_clock(1'b1, 1'b1, 1'b0, 1'b0);
    @(negedge clk);
    phase_before = fe_phase;
    gain_before  = fe_gain;
    repeat (4) drive_clock(1'b1, 1'b0, 1'b0, 1'b0);
    @(negedge clk);
    phase_after = fe_phase;
    gain_after = fe_gain;

    // Ideal angle and size of the quantized tone that the window held
    sample_i = 0;
    sample_q = 0;
    for (int k = 0; k < 4; k++) begin
      int x;
      x = clamp(round_real(amp * $cos(PI / 2.0 * k + theta)), -32, 31);
      if (k == 0) sample_i += 8 * x;
      if (k == 2) sample_i -= 8 * x;
      if (k == 1) sample_q -= 8 * x;
      if (k == 3) sample_q += 8 * x;
    end

    // Sampling later by c codes turns the tone by c * 90 / 128 degrees
    residual = $atan2(real'(sample_q), real'(sample_i)) * 180.0 / PI +
        sext(phase_after - phase_before, 7) * 90.0 / 128.0 - 45.0;
    while (residual >= 45.0) residual -= 90.0;
    while (residual < -45.0) residual += 90.0;
    expected_gain = 32.0 * $ln(256.0 / $sqrt(real'(sample_i * sample_i + sample_q * sample_q))) /
        $ln(2.0);
    step_checks++;
    if (residual > 1.5 || residual < -1.5) begin
      errors++;
      $display("%s: FAIL phase step leaves %0.2f degrees (theta %0.2f)", NAME, residual,
               theta * 180.0 / PI);
    end
    if ((gain_after - gain_before) - expected_gain > 1.5
        || (gain_after - gain_before) - expected_gain < -1.5) begin
      errors++;
      $display("%s: FAIL gain step %0d, ideal %0.2f (amplitude %0.2f)", NAME,
               gain_after - gain_before, expected_gain, amp);
    end
    repeat (3) drive_clock(1'b0, 1'b0, 1'b0, 1'b0);
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    rng = SEED;
    tone_index = 0;
    tone_amp = 16.0;
    tone_theta = 0.0;
    noise = 1.0;
    checked = 0;
    step_checks = 0;
    for (int f = 0; f < 64; f++) begin
      log_table[f] = round_real(128.0 * $ln(1.0 + (2.0 * f + 1.0) / 128.0) / $ln(2.0));
    end
    for (int k = 0; k < 256; k++) begin
      atan_table[k] = round_real($atan($pow(2.0, -k / 32.0)) * 256.0 / PI);
    end
    random_zone(1'b0);
    set = next_set;
    loop_ctl = '0;
    set_load = 1'b0;
    ta_active = 1'b0;
    adc_valid = 1'b0;
    adc_sample = '0;
    eq_valid = 1'b0;
    valid_ahead = '{default: 1'b0};
    sec_valid = 1'b0;
    sec_sample = '0;
    sec_erasure = '0;
    sec_corr = '0;
    fallback_start = 1'b0;
    fallback = 1'b0;
    eq_sample = '0;
    eq_erasure = '0;
    eq_level = '0;
    eq_err = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Directed steps over phase and amplitude
    $display("%s: zero-phase start and gain step", NAME);
    for (int i = 0; i < 16; i++) begin
      check_steps(8.0 + 23.0 * i / 15.0, 2.0 * PI * i / 16.0 + 0.1, 1'b0);
    end
    $display("%s: both steps after an erased gap", NAME);
    for (int i = 0; i < 16; i++) begin
      check_steps(8.0 + 23.0 * i / 15.0, 2.0 * PI * i / 16.0 + 0.1, 1'b1);
    end

    // Random sectors against the model
    $display("%s: random sectors against the model", NAME);
    for (int s = 0; s < SECTORS; s++) begin
      int gap;
      int len;
      int lead;
      bit load;
      bit restore;
      load = (s % 7 == 0) || pick(0, 5) == 0;
      if (s % 10 == 0 || pick(0, 9) == 0) begin
        random_zone(s % 3 == 0);
        load = 1'b1;
      end
      restore = pick(0, 2) == 0;
      tone_amp = 4.0 + pick(0, 28);
      tone_theta = pick(0, 628) / 100.0;
      noise = pick(0, 3);
      gap = pick(2, 8);
      lead = pick(1, 6);
      len = pick(20, 160);
      for (int t = 0; t < gap; t++) drive_clock(1'b0, 1'b0, 1'b0, load && t == 0);
      for (int t = 0; t < lead; t++) drive_clock(1'b1, 1'b0, 1'b0, 1'b0);
      drive_clock(1'b1, 1'b1, 1'b0, 1'b0);
      for (int t = 0; t < len; t++) drive_clock(1'b1, 1'b0, 1'b0, 1'b0);
      drive_clock(1'b0, 1'b0, restore, 1'b0);
      if (s == SECTORS / 2) begin
        rst_n <= 1'b0;
        drive_clock(1'b0, 1'b0, 1'b0, 1'b0);
        rst_n <= 1'b1;
        drive_clock(1'b0, 1'b0, 1'b0, 1'b1);
      end
    end
    repeat (10) drive_clock(1'b0, 1'b0, 1'b0, 1'b0);

    // Rules that the random run must have reached
    $display(
        "%s: %0d clocks compared, %0d steps, %0d clamped moves, %0d acquire and %0d track updates",
        NAME, checked, saw_step, saw_clamp, saw_acq_update, saw_trk_update);
    $display("%s: gain at 255 in %0d clocks, at 0 in %0d, %0d restores, %0d set loads", NAME,
             saw_gain_top, saw_gain_bottom, saw_restore, saw_set_load);
    $display(
        "%s: %0d clocks held by the two-reader wait, %0d secondary updates, %0d steps, %0d skipped",
        NAME, saw_wait, saw_sec_update, saw_sec_step, saw_sec_skip);
    if (CFG.readers > 1 && (saw_wait == 0 || saw_sec_update == 0 || saw_sec_step == 0
        || saw_sec_skip == 0)) begin
      errors++;
      $display("%s: FAIL the random run missed a two-reader rule", NAME);
    end
    if (saw_gain_top == 0 || saw_gain_bottom == 0 || saw_clamp == 0 || saw_trk_update == 0
        || saw_acq_update == 0 || saw_restore == 0 || saw_set_load == 0) begin
      errors++;
      $display("%s: FAIL the random run missed a rule", NAME);
    end
    $display("%s: finished with %0d errors", NAME, errors);
    done = 1'b1;
  end

endmodule
