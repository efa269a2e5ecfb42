// Adaptive FIR equalizer and slicer

module dsg_eq
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  dsg_set_t                                 set,
    input  logic                                     set_load,
    input  dsg_loop_ctl_t                            loop_ctl,
    input  logic                                     ta_active,
    input  logic                                     srv_hold,
    input  logic                                     dfe_valid,
    input  logic          [CFG.lanes-1:0][SMP_W-1:0] dfe_sample,
    input  logic          [CFG.lanes-1:0]            dfe_erasure,
    input  logic                                     ta_erase,
    input  logic                                     read_gate,
    input  logic          [CFG.lanes-1:0]            ref_valid,
    input  logic          [CFG.lanes-1:0][ EQ_W-1:0] ref_level,
    input  logic                                     ref_preamble,
    output logic                                     eq_valid,
    output logic          [CFG.lanes-1:0][ EQ_W-1:0] eq_sample,
    output logic          [CFG.lanes-1:0][ EQ_W-1:0] eq_level,
    output logic          [CFG.lanes-1:0][ERR_W-1:0] eq_err,
    output logic          [CFG.lanes-1:0]            eq_erasure
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned TAPS = CFG.taps;
  localparam int unsigned CENTER = (TAPS - 1) / 2;
  localparam int unsigned HISTORY = TAPS - 1;
  localparam int unsigned WINDOW = LANES + HISTORY;
  localparam int unsigned TAP_GROUPS = (TAPS + 3) / 4;
  localparam int unsigned LANE_GROUPS = (LANES + 3) / 4;
  localparam bit SIGN_SIGN = (CFG.lms == LMS_SIGN_SIGN);

  // FIR widths
  localparam int unsigned PRODUCT_W = TAP_W + SMP_W;
  localparam int unsigned GROUP_W = PRODUCT_W + 3;
  localparam int unsigned SUM_W = PRODUCT_W + 4;
  localparam int unsigned OUT_DROP = 8;
  localparam int unsigned OUT_ROUND = 128;

  // Slicer widths
  localparam int unsigned MAG_W = TGT_W;
  localparam int unsigned LEVEL_W = EQ_W + 1;
  localparam int unsigned THRESH_W = EQ_W + 3;

  // LMS widths
  localparam int unsigned ACC_FRAC = 14;
  localparam int unsigned ACC_W = TAP_W + ACC_FRAC;
  localparam int unsigned GRAD_W = ERR_W + SMP_W;
  localparam int unsigned LANE_SUM_W = GRAD_W + 2;
  localparam int unsigned GRAD_SUM_W = GRAD_W + 3;
  localparam int unsigned MU_BASE = 10;
  localparam int unsigned UPDATE_W = GRAD_SUM_W + MU_BASE;
  localparam int unsigned LEAK_BASE = 8;
  localparam int unsigned LEAK_SHIFT_W = SHIFT_W + 1;
  localparam int unsigned ACC_WIDE_W = UPDATE_W + 2;

  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  typedef logic signed [SMP_W-1:0] sample_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic signed [LANE_SUM_W-1:0] lane_sum_t;
  typedef logic signed [UPDATE_W-1:0] update_t;

  // Hold the center tap and its two neighbours out of adaptation, so that gain
  // stays with the gain loop and phase with the timing loop.
  function automatic bit constrained(input int unsigned tap);
    return (tap + 1 >= CENTER) && (tap <= CENTER + 1);
  endfunction

  function automatic logic signed [1:0] sign_of(input logic signed [SMP_W-1:0] value);
    if (value > 0) begin
      return 2'sd1;
    end else if (value < 0) begin
      return -2'sd1;
    end
    return 2'sd0;
  endfunction

  // Loop control copies
  logic              gate_q;
  logic              started;
  logic [GEAR_W-1:0] gear_count;
  logic              gate_rise;
  logic              gate_fall;
  logic              runaway;
  logic              tone;
  logic              revert;
  logic              flush;

  assign gate_fall = !loop_ctl.gate && gate_q;
  assign revert = gate_fall && runaway;
  // Drop updates in flight whenever the taps are reloaded
  assign flush = set_load || loop_ctl.restore || revert;

  dsg_loop_track u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .loop_ctl  (loop_ctl),
      .gate_q    (gate_q),
      .gate_rise (gate_rise),
      .started   (started),
      .gear_count(gear_count)
  );

  // Tap accumulators
  acc_t        [TAPS-1:0]            acc;
  logic signed [TAPS-1:0][TAP_W-1:0] tap;

  always_comb begin
    for (int i = 0; i < TAPS; i++) begin
      tap[i] = acc[i][ACC_W-1:ACC_FRAC];
    end
  end

  // Build the input window
  sample_t [HISTORY-1:0] history;
  sample_t [ WINDOW-1:0] window;

  always_comb begin
    for (int j = 0; j < HISTORY; j++) begin
      window[j] = history[j];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      window[HISTORY+lane] = dfe_sample[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (dfe_valid) begin
      for (int j = 0; j < HISTORY; j++) begin
        history[j] <= window[LANES+j];
      end
    end
  end

  // Recode each tap into radix-4 digits
  // The taps come from registers and the samples from the port late in the
  // clock, so the digits are formed on the tap side and the sample only feeds
  // the row selects of every product.
  localparam int unsigned DIGITS = (TAP_W + 1) / 2;

  logic [TAPS-1:0][DIGITS-1:0] digit_one;
  logic [TAPS-1:0][DIGITS-1:0] digit_two;
  logic [TAPS-1:0][DIGITS-1:0] digit_neg;

  always_comb begin
    for (int i = 0; i < TAPS; i++) begin
      for (int d = 0; d < DIGITS; d++) begin
        logic high;
        logic mid;
        logic low;
        high = tap[i][2*d+1];
        mid = tap[i][2*d];
        low = (d == 0) ? 1'b0 : tap[i][2*d-1];
        digit_one[i][d] = mid ^ low;
        digit_two[i][d] = (high && !mid && !low) || (!high && mid && low);
        digit_neg[i][d] = high;
      end
    end
  end

  // Multiply
  logic                           fir_valid_1;
  product_t [LANES-1:0][TAPS-1:0] product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_valid_1 <= 1'b0;
      product     <= '0;
    end else begin
      fir_valid_1 <= dfe_valid;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int i = 0; i < TAPS; i++) begin
          logic signed [PRODUCT_W-1:0] sum;
          logic signed [PRODUCT_W-1:0] once;
          sum  = '0;
          once = PRODUCT_W'(window[HISTORY+lane-i]);
          for (int d = 0; d < DIGITS; d++) begin
            logic signed [PRODUCT_W-1:0] row;
            row = digit_one[i][d] ? once : (digit_two[i][d] ? (once <<< 1) : '0);
            if (digit_neg[i][d]) begin
              row = ~row + PRODUCT_W'(1);
            end
            sum = sum + (row <<< (2 * d));
          end
          product[lane][i] <= sum;
        end
      end
    end
  end

  // Sum taps in groups of four
  logic                               fir_valid_2;
  group_t [LANES-1:0][TAP_GROUPS-1:0] tap_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_valid_2 <= 1'b0;
      tap_group   <= '0;
    end else begin
      fir_valid_2 <= fir_valid_1;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int group = 0; group < TAP_GROUPS; group++) begin
          logic signed [GROUP_W-1:0] sum;
          sum = (group == TAP_GROUPS - 1) ? GROUP_W'(OUT_ROUND) : '0;
          for (int i = 4 * group; i < 4 * group + 4; i++) begin
            if (i < TAPS) begin
              sum = sum + GROUP_W'(product[lane][i]);
            end
          end
          tap_group[lane][group] <= sum;
        end
      end
    end
  end

  // Sum the groups
  logic             fir_valid_3;
  sum_t [LANES-1:0] fir_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_valid_3 <= 1'b0;
      fir_sum     <= '0;
    end else begin
      fir_valid_3 <= fir_valid_2;
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [SUM_W-1:0] sum;
        sum = '0;
        for (int group = 0; group < TAP_GROUPS; group++) begin
          sum = sum + SUM_W'(tap_group[lane][group]);
        end
        fir_sum[lane] <= sum;
      end
    end
  end

  // Sort the target magnitudes
  logic [MAG_W-1:0] mag_p;
  logic [MAG_W-1:0] mag_q;
  logic [MAG_W-1:0] mag_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_p <= '0;
      mag_q <= '0;
      mag_r <= '0;
    end else begin
      logic [MAG_W-1:0] m0;
      logic [MAG_W-1:0] m1;
      logic [MAG_W-1:0] m2;
      logic             above_10;
      logic             above_21;
      logic             above_20;
      m0 = set.zone.target_g0[TGT_W-1] ? MAG_W'(-set.zone.target_g0) : MAG_W'(set.zone.target_g0);
      m1 = set.zone.target_g1[TGT_W-1] ? MAG_W'(-set.zone.target_g1) : MAG_W'(set.zone.target_g1);
      m2 = set.zone.target_g2[TGT_W-1] ? MAG_W'(-set.zone.target_g2) : MAG_W'(set.zone.target_g2);

      // Compare every pair at once and select, giving the order of three swaps in turn
      above_10 = m1 > m0;
      above_21 = m2 > m1;
      above_20 = m2 > m0;
      if (above_20 && above_21) begin
        mag_p <= m2;
        mag_q <= above_10 ? m1 : m0;
        mag_r <= above_10 ? m0 : m1;
      end else if (above_10) begin
        mag_p <= m1;
        mag_q <= above_20 ? m2 : m0;
        mag_r <= above_20 ? m0 : m2;
      end else begin
        mag_p <= m0;
        mag_q <= above_21 ? m2 : m1;
        mag_r <= above_21 ? m1 : m2;
      end
    end
  end

  // Form the positive levels
  logic        [LEVEL_W-1:0] level_7_pre;
  logic        [LEVEL_W-1:0] level_6_pre;
  logic        [LEVEL_W-1:0] level_5_pre;
  logic signed [  LEVEL_W:0] level_4_pre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_7_pre <= '0;
      level_6_pre <= '0;
      level_5_pre <= '0;
      level_4_pre <= '0;
    end else begin
      level_7_pre <= LEVEL_W'(mag_p) + LEVEL_W'(mag_q) + LEVEL_W'(mag_r);
      level_6_pre <= LEVEL_W'(mag_p) + LEVEL_W'(mag_q) - LEVEL_W'(mag_r);
      level_5_pre <= LEVEL_W'(mag_p) - LEVEL_W'(mag_q) + LEVEL_W'(mag_r);
      level_4_pre <= $signed({2'b00, mag_p}) - $signed({2'b00, mag_q}) - $signed({2'b00, mag_r});
    end
  end

  // Form the thresholds
  logic [         3:0][LEVEL_W-1:0] level;
  logic [THRESH_W-1:0]              thresh_45;
  logic [THRESH_W-1:0]              thresh_56;
  logic [THRESH_W-1:0]              thresh_67;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level     <= '0;
      thresh_45 <= '0;
      thresh_56 <= '0;
      thresh_67 <= '0;
    end else begin
      logic [LEVEL_W-1:0] level_4;
      level_4 = level_4_pre[LEVEL_W] ? LEVEL_W'(-level_4_pre) : LEVEL_W'(level_4_pre);
      level[0]  <= level_4;
      level[1]  <= level_5_pre;
      level[2]  <= level_6_pre;
      level[3]  <= level_7_pre;
      thresh_45 <= THRESH_W'(level_4) + THRESH_W'(level_5_pre);
      thresh_56 <= THRESH_W'(level_5_pre) + THRESH_W'(level_6_pre);
      thresh_67 <= THRESH_W'(level_6_pre) + THRESH_W'(level_7_pre);
    end
  end

  // Slice
  logic [LANES-1:0][EQ_W-1:0] slice_sample;
  logic [LANES-1:0][EQ_W-1:0] slice_level;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [  SUM_W-1:0] scaled;
      logic signed [   EQ_W-1:0] value;
      logic signed [ THRESH_W:0] twice;
      logic        [LEVEL_W-1:0] magnitude;
      scaled = fir_sum[lane] >>> OUT_DROP;
      if (scaled > SUM_W'(63)) begin
        value = 7'sd63;
      end else if (scaled < -SUM_W'(64)) begin
        value = -7'sd64;
      end else begin
        value = scaled[EQ_W-1:0];
      end
      twice = (THRESH_W + 1)'(value) <<< 1;
      if (value < 0) begin
        twice = -twice;
      end
      if (twice > $signed({1'b0, thresh_67})) begin
        magnitude = level[3];
      end else if (twice > $signed({1'b0, thresh_56})) begin
        magnitude = level[2];
      end else if (twice > $signed({1'b0, thresh_45})) begin
        magnitude = level[1];
      end else begin
        magnitude = level[0];
      end
      slice_sample[lane] = value;
      slice_level[lane]  = (value < 0) ? EQ_W'(-magnitude) : EQ_W'(magnitude);
    end
  end

  // Take the known level of the next output
  // The reference arrives a clock ahead of its output. The preamble levels apply
  // only if this output matched the pattern in all lanes but one, and no known
  // level applies after the gate has fallen.
  logic [LANES-1:0] known;
  logic [LANES-1:0] known_next;

  always_comb begin
    int   misses;
    logic preamble_ok;
    misses = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (eq_level[lane] != ref_level[lane]) misses++;
    end
    preamble_ok = ref_preamble && eq_valid && (misses <= 1);
    for (int lane = 0; lane < LANES; lane++) begin
      known_next[lane] = read_gate && (preamble_ok || ref_valid[lane]);
    end
  end

  // Register the outputs and the slicer error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_valid  <= 1'b0;
      eq_sample <= '0;
      eq_level  <= '0;
      eq_err    <= '0;
      known     <= '0;
    end else begin
      eq_valid  <= fir_valid_3;
      eq_sample <= slice_sample;
      eq_level  <= slice_level;
      known     <= known_next;
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [EQ_W:0] diff;
        diff = (EQ_W + 1)'($signed(slice_sample[lane])) -
            (EQ_W + 1)'($signed(known_next[lane] ? ref_level[lane] : slice_level[lane]));
        eq_err[lane] <= ERR_W'(diff);
      end
    end
  end

  // Mark the outputs, in step with the FIR pipeline
  dsg_eq_erase #(
      .CFG(CFG)
  ) u_erase (
      .clk        (clk),
      .rst_n      (rst_n),
      .dfe_valid  (dfe_valid),
      .dfe_erasure(dfe_erasure),
      .ta_erase   (ta_erase),
      .eq_erasure (eq_erasure)
  );

  // Delay the window to the error clock
  localparam int unsigned WINDOW_DELAY = 5;
  sample_t [WINDOW_DELAY-1:0][WINDOW-1:0] window_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_pipe <= '0;
    end else begin
      window_pipe[0] <= window;
      for (int stage = 1; stage < WINDOW_DELAY; stage++) begin
        window_pipe[stage] <= window_pipe[stage-1];
      end
    end
  end

  // Register the masked error
  logic               lms_live_1;
  logic [SHIFT_W-1:0] lms_mu_1;
  err_t [  LANES-1:0] lms_err_1;
  logic               lms_enable;
  logic [SHIFT_W-1:0] mu_now;

  assign lms_enable = eq_valid && loop_ctl.gate && started && !loop_ctl.hold &&
      !loop_ctl.tap_hold && !set.glb.eq_freeze && !ta_active && !runaway && !tone && !srv_hold;
  assign mu_now = (gear_count >= set.zone.eq_gear) ? set.zone.eq_mu_trk : set.zone.eq_mu_acq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_live_1 <= 1'b0;
      lms_mu_1   <= '0;
      lms_err_1  <= '0;
    end else begin
      lms_live_1 <= lms_enable && !flush;
      lms_mu_1   <= mu_now;
      for (int lane = 0; lane < LANES; lane++) begin
        if ((known[lane] || loop_ctl.data_field) && !eq_erasure[lane]) begin
          lms_err_1[lane] <= eq_err[lane];
        end else begin
          lms_err_1[lane] <= '0;
        end
      end
    end
  end

  // Multiply error by sample
  logic                           lms_live_2;
  logic  [SHIFT_W-1:0]            lms_mu_2;
  grad_t [   TAPS-1:0][LANES-1:0] gradient;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_live_2 <= 1'b0;
      lms_mu_2   <= '0;
      gradient   <= '0;
    end else begin
      lms_live_2 <= lms_live_1 && !flush;
      lms_mu_2   <= lms_mu_1;
      for (int i = 0; i < TAPS; i++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          logic signed [SMP_W-1:0] x;
          x = window_pipe[WINDOW_DELAY-1][HISTORY+lane-i];
          if (SIGN_SIGN) begin
            gradient[i][lane] <= GRAD_W'(sign_of(SMP_W'(lms_err_1[lane])) * sign_of(x));
          end else begin
            gradient[i][lane] <= GRAD_W'($signed(lms_err_1[lane]) * x);
          end
        end
      end
    end
  end

  // Sum lanes in groups of four
  logic                                     lms_live_3;
  logic      [SHIFT_W-1:0]                  lms_mu_3;
  lane_sum_t [   TAPS-1:0][LANE_GROUPS-1:0] lane_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_live_3 <= 1'b0;
      lms_mu_3   <= '0;
      lane_group <= '0;
    end else begin
      lms_live_3 <= lms_live_2 && !flush;
      lms_mu_3   <= lms_mu_2;
      for (int i = 0; i < TAPS; i++) begin
        for (int group = 0; group < LANE_GROUPS; group++) begin
          logic signed [LANE_SUM_W-1:0] sum;
          sum = '0;
          for (int lane = 4 * group; lane < 4 * group + 4; lane++) begin
            if (lane < LANES) begin
              sum = sum + LANE_SUM_W'(gradient[i][lane]);
            end
          end
          lane_group[i][group] <= sum;
        end
      end
    end
  end

  // Register the leakage shift, which changes only with set_load. Every update in
  // flight is dropped on set_load, so no update sees the old shift.
  logic                    leak_on;
  logic [LEAK_SHIFT_W-1:0] leak_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leak_on    <= 1'b0;
      leak_shift <= '0;
    end else begin
      leak_on    <= set.zone.eq_leak != '0;
      leak_shift <= LEAK_SHIFT_W'(set.zone.eq_leak) + LEAK_SHIFT_W'(LEAK_BASE);
    end
  end

  // Scale by the step size and form the leakage
  logic               lms_live_4;
  update_t [TAPS-1:0] update;
  acc_t    [TAPS-1:0] leak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_live_4 <= 1'b0;
      update     <= '0;
      leak       <= '0;
    end else begin
      lms_live_4 <= lms_live_3 && !flush;
      for (int i = 0; i < TAPS; i++) begin
        logic signed [GRAD_SUM_W-1:0] sum;
        sum = '0;
        for (int group = 0; group < LANE_GROUPS; group++) begin
          sum = sum + GRAD_SUM_W'(lane_group[i][group]);
        end
        update[i] <= (UPDATE_W'(sum) <<< MU_BASE) >>> lms_mu_3;
        if (leak_on) begin
          leak[i] <= acc[i] >>> leak_shift;
        end else begin
          leak[i] <= '0;
        end
      end
    end
  end

  // Apply the update with saturation
  acc_t [TAPS-1:0] acc_next;
  acc_t [TAPS-1:0] acc_saved;

  always_comb begin
    for (int i = 0; i < TAPS; i++) begin
      logic signed [ACC_WIDE_W-1:0] wide;
      wide = ACC_WIDE_W'(acc[i]) - ACC_WIDE_W'(update[i]) - ACC_WIDE_W'(leak[i]);
      if (wide > ACC_WIDE_W'(ACC_MAX)) begin
        acc_next[i] = ACC_MAX;
      end else if (wide < ACC_WIDE_W'(ACC_MIN)) begin
        acc_next[i] = ACC_MIN;
      end else begin
        acc_next[i] = wide[ACC_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc       <= '0;
      acc_saved <= '0;
    end else begin
      for (int i = 0; i < TAPS; i++) begin
        if (set_load) begin
          acc[i] <= ACC_W'($signed(set.zone.tap_init[i])) <<< ACC_FRAC;
        end else if (loop_ctl.restore || revert) begin
          acc[i] <= acc_saved[i];
        end else if (lms_live_4 && !srv_hold && !constrained(i)) begin
          acc[i] <= acc_next[i];
        end
        if (set_load) begin
          acc_saved[i] <= ACC_W'($signed(set.zone.tap_init[i])) <<< ACC_FRAC;
        end else if (gate_rise) begin
          acc_saved[i] <= acc[i];
        end
      end
    end
  end

  // Guard against runaway and single tones
  dsg_eq_guard #(
      .CFG(CFG)
  ) u_guard (
      .clk       (clk),
      .rst_n     (rst_n),
      .set       (set),
      .set_load  (set_load),
      .loop_ctl  (loop_ctl),
      .eq_valid  (eq_valid),
      .eq_level  (eq_level),
      .eq_err    (eq_err),
      .eq_erasure(eq_erasure),
      .runaway   (runaway),
      .tone      (tone)
  );

`ifndef SYNTHESIS
  // Shadow registers for the latency checks
  localparam int unsigned FIR_DELAY = 4;
  logic [          2:0] settle;
  logic [FIR_DELAY-1:0] valid_line;
  logic [    LANES-1:0] lms_marked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle     <= '0;
      valid_line <= '0;
      lms_marked <= '0;
    end else begin
      if (settle != '1) begin
        settle <= settle + 3'd1;
      end
      valid_line[0] <= dfe_valid;
      for (int stage = 1; stage < FIR_DELAY; stage++) begin
        valid_line[stage] <= valid_line[stage-1];
      end
      lms_marked <= eq_erasure;
    end
  end

  // Assertions

  assert_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) (settle >= 3'd4) |-> (eq_valid == valid_line[FIR_DELAY-1]));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_unmarked
    assert_lms_sum_unmarked :
    assert property (@(posedge clk) disable iff (!rst_n) lms_marked[lane] |-> (lms_err_1[lane] == '0));
  end

  assert_runaway_in_gate :
  assert property (@(posedge clk) disable iff (!rst_n) runaway |-> gate_q);

  assert_started_in_gate :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> gate_q);

  assert_servo_taps_held :
  assert property (@(posedge clk) disable iff (!rst_n) (srv_hold && !flush) |=> $stable(acc));

  // Shadow of each tap change for the plain-expression form
  logic [TAPS-1:0] applying;
  logic [TAPS-1:0] change_up;
  logic [TAPS-1:0] change_down;
  logic [TAPS-1:0] applied_q;
  logic [TAPS-1:0] rising_q;
  logic [TAPS-1:0] falling_q;
  acc_t [TAPS-1:0] acc_q;

  always_comb begin
    for (int i = 0; i < TAPS; i++) begin
      logic signed [ACC_WIDE_W-1:0] change;
      change = -ACC_WIDE_W'(update[i]) - ACC_WIDE_W'(leak[i]);
      applying[i] = lms_live_4 && !flush && !srv_hold && !constrained(i);
      change_up[i] = change > 0;
      change_down[i] = change < 0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q <= '0;
      rising_q  <= '0;
      falling_q <= '0;
      acc_q     <= '0;
    end else begin
      applied_q <= applying;
      rising_q  <= change_up;
      falling_q <= change_down;
      acc_q     <= acc;
    end
  end

  for (genvar i = 0; i < TAPS; i++) begin : g_tap_checks
    // Taps saturate and never wrap
    assert_tap_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(applied_q[i] && ((rising_q[i] && (acc[i] < acc_q[i])) ||
        (falling_q[i] && (acc[i] > acc_q[i])))));

    assert_tap_no_wrap_up :
    assert property (@(posedge clk) disable iff (!rst_n)
      (applying[i] && change_up[i]) |=> (acc[i] >= acc_q[i]));

    assert_tap_no_wrap_down :
    assert property (@(posedge clk) disable iff (!rst_n)
      (applying[i] && change_down[i]) |=> (acc[i] <= acc_q[i]));

    if (constrained(i)) begin : g_constrained
      assert_constrained_held :
      assert property (@(posedge clk) disable iff (!rst_n) !flush |=> (acc[i] == acc_q[i]));
    end
  end
`endif

endmodule
