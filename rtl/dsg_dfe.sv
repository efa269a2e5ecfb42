// Offset, asymmetry and asperity front end

module dsg_dfe
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t    CFG    = DSG_LARGE,
    parameter int unsigned READER = 0
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  dsg_set_t                                 set,
    input  logic                                     set_load,
    input  dsg_loop_ctl_t                            loop_ctl,
    input  logic                                     srv_hold,
    input  logic                                     fallback,
    input  logic                                     adc_valid,
    input  logic          [CFG.lanes-1:0][ADC_W-1:0] adc_sample,
    input  logic                                     eq_valid,
    input  logic          [CFG.lanes-1:0][ERR_W-1:0] eq_err,
    input  logic          [CFG.lanes-1:0]            eq_erasure,
    output logic                                     dfe_valid,
    output logic          [CFG.lanes-1:0][SMP_W-1:0] dfe_sample,
    output logic          [CFG.lanes-1:0]            dfe_erasure,
    output logic          [   POLE_W-1:0]            fe_pole,
    output logic                                     ta_active,
    output logic                                     ta_erase
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LANE_LOG2 = $clog2(LANES);
  localparam int unsigned GROUPS = (LANES + 3) / 4;
  localparam int unsigned SQUARE_W = 11;
  localparam int unsigned ASYM_W = 20;
  localparam int unsigned ASYM_DROP = 7;
  localparam int unsigned CORR_W = 14;
  localparam int unsigned CORR_DROP = 4;
  localparam int unsigned OFFSET_W = 24;
  localparam int unsigned OFFSET_FRAC = 16;
  localparam int unsigned OFFSET_Q_W = 13;
  localparam int unsigned OFFSET_Q_DROP = OFFSET_FRAC - CORR_DROP;
  localparam int unsigned ROUND_HALF = 8;
  localparam int unsigned GROUP_W = ERR_W + 2;
  localparam int unsigned TOTAL_W = ERR_W + 3;
  localparam int unsigned STEP_W = TOTAL_W + OFFSET_FRAC;
  localparam int unsigned WIDE_W = OFFSET_W + 4;
  localparam int unsigned SHIFT_SUM_W = SHIFT_W + 1;

  typedef logic signed [GROUP_W-1:0] group_t;

  // Asperity detector
  localparam int unsigned TA_CLOCKS = 4;
  localparam int unsigned TA_CLOCKS_LOG2 = 2;
  localparam int unsigned TA_HOLD_W = 6;
  localparam int unsigned TA_HOLD_UNIT_LOG2 = 6;
  localparam int unsigned TA_QUIET_W = TA_HOLD_W + TA_HOLD_UNIT_LOG2 - LANE_LOG2;
  localparam int unsigned TA_RETRIP_W = TA_QUIET_W + 2;
  localparam int unsigned TA_STEP_W = 10;
  localparam int unsigned TA_GAP_LOG2_BASE = 2;
  localparam int unsigned TA_SUM_W = ADC_W + LANE_LOG2;
  localparam int unsigned TA_CLIP_W = LANE_LOG2 + 1;
  localparam int unsigned TA_WINDOW_W = TA_SUM_W + TA_CLOCKS_LOG2;
  localparam int unsigned TA_WINDOW_CLIP_W = TA_CLIP_W + TA_CLOCKS_LOG2;
  localparam int unsigned TA_LEVEL_W = 8;
  localparam int unsigned TA_LIMIT_W = TA_LEVEL_W + TA_CLOCKS_LOG2 + LANE_LOG2;
  localparam logic [ADC_W-1:0] ADC_MAX = {1'b0, {(ADC_W - 1) {1'b1}}};
  localparam logic [ADC_W-1:0] ADC_MIN = {1'b1, {(ADC_W - 1) {1'b0}}};

  typedef logic signed [TA_SUM_W-1:0] ta_sum_t;

  localparam logic signed [OFFSET_W-1:0] OFFSET_MAX = {1'b0, {(OFFSET_W - 1) {1'b1}}};
  localparam logic signed [OFFSET_W-1:0] OFFSET_MIN = {1'b1, {(OFFSET_W - 1) {1'b0}}};

  // Role from the active set
  localparam int unsigned SEC_DELAY = 4;

  logic secondary;
  logic mute;
  logic sec_hold;

  assign secondary = (CFG.readers > 1) && (READER != 32'(set.zone.primary));
  assign mute = secondary && !set.zone.two_reader;
  assign sec_hold = secondary && (fallback || !set.zone.two_reader);

  // Loop control copies
  logic               gate_q;
  logic               started;
  logic [ GEAR_W-1:0] gear_count;
  logic               gate_rise;
  logic               flush;
  logic               adapt;
  logic [SHIFT_W-1:0] shift_now;
  logic               waited;

  assign flush  = set_load || loop_ctl.restore;
  assign waited = (gear_count >= GEAR_W'(reader_wait(set.zone, CFG)));
  assign adapt  = eq_valid && loop_ctl.gate && started && waited && !loop_ctl.hold && !sec_hold;

  always_comb begin
    if (secondary) begin
      shift_now = set.zone.sec_ofs_shift;
    end else if (gear_count >= set.zone.eq_gear) begin
      shift_now = set.zone.dfe_trk;
    end else begin
      shift_now = set.zone.dfe_acq;
    end
  end

  dsg_loop_track u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .loop_ctl  (loop_ctl),
      .gate_q    (gate_q),
      .gate_rise (gate_rise),
      .started   (started),
      .gear_count(gear_count)
  );

  // Sum the port samples and count clipped ones ahead of the port register, so
  // that the window of a clock is judged in that clock
  ta_sum_t                 adc_sum;
  logic    [TA_CLIP_W-1:0] adc_clips;

  always_comb begin
    adc_sum   = '0;
    adc_clips = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      adc_sum = adc_sum + TA_SUM_W'($signed(adc_sample[lane]));
      adc_clips = adc_clips +
          TA_CLIP_W'((adc_sample[lane] == ADC_MAX) || (adc_sample[lane] == ADC_MIN));
    end
    if (!adc_valid) begin
      adc_sum   = '0;
      adc_clips = '0;
    end
  end

  // Port register, with the square of each sample and the clock sums
  logic                                  port_valid;
  logic    [    LANES-1:0][   ADC_W-1:0] port_sample;
  logic    [    LANES-1:0][SQUARE_W-1:0] port_square;
  ta_sum_t                               port_sum;
  logic    [TA_CLIP_W-1:0]               port_clips;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid  <= 1'b0;
      port_sample <= '0;
      port_square <= '0;
      port_sum    <= '0;
      port_clips  <= '0;
    end else begin
      port_valid  <= adc_valid;
      port_sample <= adc_sample;
      port_sum    <= adc_sum;
      port_clips  <= adc_clips;
      for (int lane = 0; lane < LANES; lane++) begin
        port_square[lane] <= SQUARE_W'($signed(adc_sample[lane]) * $signed(adc_sample[lane]));
      end
    end
  end

  // Register the asymmetry coefficient, which changes only with set_load, so
  // that the multiply starts at a register. A new set applies from the clock
  // after set_load.
  logic signed [7:0] asym_coef;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asym_coef <= '0;
    end else begin
      asym_coef <= secondary ? set.zone.sec_asym_a : set.zone.asym_a;
    end
  end

  // Correct asymmetry and offset with one 8 by 11 multiply and a three-input sum
  logic signed [OFFSET_Q_W-1:0]            offset_q;
  logic        [     LANES-1:0][SMP_W-1:0] corrected_sample;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [ ADC_W-1:0] x;
      logic signed [ASYM_W-1:0] asym;
      logic signed [CORR_W-1:0] corr;
      logic signed [CORR_W-1:0] scaled;
      x      = $signed(port_sample[lane]);
      asym   = ASYM_W'(asym_coef * $signed({1'b0, port_square[lane]}));
      corr   = (CORR_W'(x) <<< 5) - CORR_W'(asym >>> ASYM_DROP) - CORR_W'(offset_q);
      scaled = corr >>> CORR_DROP;
      if (scaled > CORR_W'(127)) begin
        corrected_sample[lane] = 8'sd127;
      end else if (scaled < -CORR_W'(128)) begin
        corrected_sample[lane] = -8'sd128;
      end else begin
        corrected_sample[lane] = scaled[SMP_W-1:0];
      end
    end
  end

  // Flag clipped samples
  logic [LANES-1:0] clipped;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      clipped[lane] = port_valid && ((port_sample[lane] == ADC_MAX) || (port_sample[lane] == ADC_MIN));
    end
  end

  // Keep the three earlier clock sums as one partial window
  ta_sum_t     [       TA_CLOCKS-2:0]                ta_sum_line;
  logic        [       TA_CLOCKS-2:0][TA_CLIP_W-1:0] ta_clip_line;
  logic signed [     TA_WINDOW_W-1:0]                ta_part_sum;
  logic        [TA_WINDOW_CLIP_W-1:0]                ta_part_clips;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_sum_line   <= '0;
      ta_clip_line  <= '0;
      ta_part_sum   <= '0;
      ta_part_clips <= '0;
    end else begin
      ta_sum_line[0]  <= port_sum;
      ta_clip_line[0] <= port_clips;
      for (int index = 1; index < TA_CLOCKS - 1; index++) begin
        ta_sum_line[index]  <= ta_sum_line[index-1];
        ta_clip_line[index] <= ta_clip_line[index-1];
      end
      ta_part_sum <= TA_WINDOW_W'(port_sum) + TA_WINDOW_W'(ta_sum_line[0]) +
          TA_WINDOW_W'(ta_sum_line[1]);
      ta_part_clips <= TA_WINDOW_CLIP_W'(port_clips) + TA_WINDOW_CLIP_W'(ta_clip_line[0]) +
          TA_WINDOW_CLIP_W'(ta_clip_line[1]);
    end
  end

  // Sum the window and compare against the detection and release levels
  logic                               ta_run;
  logic signed [     TA_WINDOW_W-1:0] ta_window_sum;
  logic        [TA_WINDOW_CLIP_W-1:0] ta_window_clips;
  logic        [      TA_LIMIT_W-1:0] ta_magnitude;
  logic        [      TA_LIMIT_W-1:0] ta_limit;
  logic        [      TA_LEVEL_W-1:0] ta_release_level;
  logic        [      TA_LIMIT_W-1:0] ta_release_limit;
  logic                               ta_detect;
  logic                               ta_quiet;

  assign ta_run = set.glb.ta_enable && loop_ctl.gate && !mute;
  assign ta_window_sum = TA_WINDOW_W'(port_sum) + ta_part_sum;
  assign ta_window_clips = TA_WINDOW_CLIP_W'(port_clips) + ta_part_clips;
  assign ta_magnitude = ta_window_sum[TA_WINDOW_W-1] ? TA_LIMIT_W'(-ta_window_sum) : TA_LIMIT_W'(ta_window_sum);
  assign ta_limit = TA_LIMIT_W'(set.zone.ta_level) << (TA_CLOCKS_LOG2 + LANE_LOG2);
  assign ta_release_level = (set.zone.ta_release != '0) ? set.zone.ta_release : set.zone.ta_level;
  assign ta_release_limit = TA_LIMIT_W'(ta_release_level) << (TA_CLOCKS_LOG2 + LANE_LOG2);
  assign ta_detect = ta_run &&
      ((ta_magnitude > ta_limit) ||
       ((set.zone.ta_clip_count != '0) &&
        (TA_WINDOW_CLIP_W'(set.zone.ta_clip_count) <= ta_window_clips) &&
        (set.zone.ta_clip_count[TA_LEVEL_W-1:TA_WINDOW_CLIP_W] == '0)));
  assign ta_quiet = !ta_detect && (ta_magnitude <= ta_release_limit);

  // Erase until the first quiet window, release after the hold
  logic [TA_QUIET_W-1:0] ta_hold_clocks;
  logic [TA_QUIET_W-1:0] ta_quiet_count;
  logic [TA_QUIET_W-1:0] ta_quiet_next;
  logic                  ta_held;
  logic                  ta_active_next;
  logic                  ta_erase_next;

  assign ta_hold_clocks = TA_QUIET_W'(set.zone.ta_hold) << (TA_HOLD_UNIT_LOG2 - LANE_LOG2);
  assign ta_held = (ta_quiet_count >= ta_hold_clocks);

  always_comb begin
    ta_active_next = 1'b0;
    ta_erase_next  = 1'b0;
    ta_quiet_next  = '0;
    if (ta_detect) begin
      ta_active_next = 1'b1;
      ta_erase_next  = 1'b1;
    end else if (ta_run && ta_active) begin
      if (!ta_quiet) begin
        ta_active_next = 1'b1;
        ta_erase_next  = ta_erase;
      end else if (!ta_held) begin
        ta_active_next = 1'b1;
        ta_quiet_next  = ta_quiet_count + TA_QUIET_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_quiet_count <= '0;
      ta_active      <= 1'b0;
      ta_erase       <= 1'b0;
    end else if (!srv_hold) begin
      ta_quiet_count <= ta_quiet_next;
      ta_active      <= ta_active_next;
      ta_erase       <= ta_erase_next;
    end
  end

  // Step intervals of the pole in the gate and in the gap
  logic [  TA_STEP_W-1:0] gap_interval;
  logic [  TA_STEP_W-1:0] hold_interval;
  logic [TA_RETRIP_W-1:0] retrip_load;

  assign gap_interval = TA_STEP_W'(1) << (TA_GAP_LOG2_BASE + 32'(set.zone.ta_gap_step));
  assign hold_interval = TA_STEP_W'(ta_hold_clocks);
  assign retrip_load = (set.zone.ta_retrip[0] ? TA_RETRIP_W'(ta_hold_clocks) : '0) +
      (set.zone.ta_retrip[1] ? TA_RETRIP_W'(ta_hold_clocks) << 1 : '0);

  // Choose the pole code
  logic [     POLE_W-1:0] pole_toward;
  logic [  TA_STEP_W-1:0] step_count;
  logic [TA_RETRIP_W-1:0] retrip_count;
  logic                   step_flag;
  logic                   return_flag;
  logic [     POLE_W-1:0] pole_next;
  logic [  TA_STEP_W-1:0] step_count_next;
  logic [TA_RETRIP_W-1:0] retrip_count_next;
  logic                   step_flag_next;
  logic                   return_flag_next;
  logic                   pole_away;
  logic                   gap_step;
  logic                   hold_step;
  logic                   step_due;

  assign pole_toward = (fe_pole > set.zone.pole_code) ? fe_pole - POLE_W'(1) : fe_pole + POLE_W'(1);
  assign pole_away = (fe_pole != set.zone.pole_code);
  assign gap_step = !ta_run && (ta_active || step_flag || return_flag) && pole_away;
  assign hold_step = ta_run && step_flag && pole_away;
  assign step_due = ({1'b0, step_count} + 1'b1) >= {1'b0, gap_step ? gap_interval : hold_interval};

  always_comb begin
    pole_next         = set.zone.pole_code;
    step_count_next   = '0;
    retrip_count_next = '0;
    step_flag_next    = 1'b0;
    return_flag_next  = 1'b0;
    if (mute) begin
      pole_next = set.zone.pole_code;
    end else if (ta_active_next) begin
      pole_next       = set.zone.pole_ta;
      step_count_next = '1;
      step_flag_next  = step_flag || (!ta_active && (retrip_count != '0));
    end else if (gap_step || hold_step) begin
      if (step_due) begin
        pole_next = pole_toward;
      end else begin
        pole_next       = fe_pole;
        step_count_next = step_count + TA_STEP_W'(1);
      end
      step_flag_next   = hold_step;
      return_flag_next = gap_step;
    end else if (!ta_run) begin
      pole_next = set.zone.pole_code;
    end else if (ta_active && !step_flag) begin
      retrip_count_next = retrip_load;
    end else begin
      retrip_count_next = (retrip_count != '0) ? retrip_count - TA_RETRIP_W'(1) : '0;
      step_flag_next    = step_flag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_pole      <= '0;
      step_count   <= '0;
      retrip_count <= '0;
      step_flag    <= 1'b0;
      return_flag  <= 1'b0;
    end else if (!srv_hold) begin
      fe_pole      <= pole_next;
      step_count   <= step_count_next;
      retrip_count <= retrip_count_next;
      step_flag    <= step_flag_next;
      return_flag  <= return_flag_next;
    end
  end

  // Register the outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfe_valid   <= 1'b0;
      dfe_sample  <= '0;
      dfe_erasure <= '0;
    end else begin
      dfe_valid  <= port_valid;
      dfe_sample <= corrected_sample;
      for (int lane = 0; lane < LANES; lane++) begin
        dfe_erasure[lane] <= set.glb.ta_enable && clipped[lane] && !mute;
      end
    end
  end

  // Lane errors, the slicer error or the secondary's own samples
  logic [LANES-1:0][ERR_W-1:0] lane_err;
  logic [LANES-1:0]            lane_mark;

  if (CFG.readers > 1) begin : g_own
    // Delay the own samples by the equalizer latency, so that they line up with eq_valid
    // and loop_ctl as the slicer error does
    logic [SEC_DELAY-1:0][LANES-1:0][SMP_W-1:0] own_sample;
    logic [SEC_DELAY-1:0][LANES-1:0]            own_erasure;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        own_sample  <= '0;
        own_erasure <= '0;
      end else begin
        own_sample  <= {own_sample[SEC_DELAY-2:0], dfe_sample};
        own_erasure <= {own_erasure[SEC_DELAY-2:0], dfe_erasure};
      end
    end

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (secondary) begin
          lane_mark[lane] = own_erasure[SEC_DELAY-1][lane];
          lane_err[lane]  = lane_mark[lane] ? '0 : own_sample[SEC_DELAY-1][lane];
        end else begin
          lane_mark[lane] = eq_erasure[lane];
          lane_err[lane]  = lane_mark[lane] ? '0 : eq_err[lane];
        end
      end
    end
  end else begin : g_slicer
    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_mark[lane] = eq_erasure[lane];
        lane_err[lane]  = lane_mark[lane] ? '0 : eq_err[lane];
      end
    end
  end

  // Register the error
  logic                          err_live;
  logic [SHIFT_W-1:0]            err_shift;
  logic [  LANES-1:0][ERR_W-1:0] err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_live  <= 1'b0;
      err_shift <= '0;
      err_q     <= '0;
    end else begin
      err_live  <= adapt && !flush;
      err_shift <= shift_now;
      err_q     <= lane_err;
    end
  end

  // Sum groups of four lanes
  logic                 group_live;
  logic   [SHIFT_W-1:0] group_shift;
  group_t [ GROUPS-1:0] group_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_live  <= 1'b0;
      group_shift <= '0;
      group_sum   <= '0;
    end else begin
      group_live  <= err_live && !flush;
      group_shift <= err_shift;
      for (int group = 0; group < GROUPS; group++) begin
        logic signed [GROUP_W-1:0] sum;
        sum = '0;
        for (int lane = 4 * group; lane < 4 * group + 4; lane++) begin
          if (lane < LANES) begin
            sum = sum + GROUP_W'($signed(err_q[lane]));
          end
        end
        group_sum[group] <= sum;
      end
    end
  end

  // Scale the mean error
  logic signed [    TOTAL_W-1:0] total;
  logic        [SHIFT_SUM_W-1:0] step_shift;
  logic                          step_live;
  logic signed [     STEP_W-1:0] step;

  always_comb begin
    total = '0;
    for (int group = 0; group < GROUPS; group++) begin
      total = total + TOTAL_W'(group_sum[group]);
    end
  end

  assign step_shift = SHIFT_SUM_W'(group_shift) + SHIFT_SUM_W'(LANE_LOG2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_live <= 1'b0;
      step      <= '0;
    end else begin
      step_live <= group_live && !flush;
      step      <= (STEP_W'(total) <<< OFFSET_FRAC) >>> step_shift;
    end
  end

  // Integrate the offset
  logic signed [OFFSET_W-1:0] offset_acc;
  logic signed [OFFSET_W-1:0] offset_saved;
  logic signed [  WIDE_W-1:0] offset_wide;
  logic signed [OFFSET_W-1:0] offset_next;

  assign offset_wide = WIDE_W'(offset_acc) + WIDE_W'(step);

  always_comb begin
    if (offset_wide > WIDE_W'(OFFSET_MAX)) begin
      offset_next = OFFSET_MAX;
    end else if (offset_wide < WIDE_W'(OFFSET_MIN)) begin
      offset_next = OFFSET_MIN;
    end else begin
      offset_next = offset_wide[OFFSET_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_acc   <= '0;
      offset_saved <= '0;
    end else begin
      if (set_load) begin
        offset_acc <= '0;
      end else if (loop_ctl.restore) begin
        offset_acc <= offset_saved;
      end else if (step_live && !srv_hold) begin
        offset_acc <= offset_next;
      end
      if (set_load) begin
        offset_saved <= '0;
      end else if (gate_rise) begin
        offset_saved <= offset_acc;
      end
    end
  end

  // Round the applied offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
    end else begin
      offset_q <= OFFSET_Q_W'(offset_acc >>> OFFSET_Q_DROP) - OFFSET_Q_W'(ROUND_HALF);
    end
  end

`ifndef SYNTHESIS
  // Shadow registers for the checks
  logic        [         1:0] valid_line;
  logic        [         1:0] settle;
  logic signed [OFFSET_W-1:0] offset_acc_q;
  logic                       ta_run_q;
  logic                       ta_active_q;
  logic        [  POLE_W-1:0] pole_ta_q;
  logic        [  POLE_W-1:0] pole_code_q;
  logic        [  POLE_W-1:0] fe_pole_q;
  logic                       ta_detect_q;
  logic                       ta_quiet_q;
  logic                       ta_held_q;
  logic                       gate_rise_q;
  logic        [   LANES-1:0] err_marked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line   <= '0;
      settle       <= '0;
      offset_acc_q <= '0;
      ta_run_q     <= 1'b0;
      ta_active_q  <= 1'b0;
      pole_ta_q    <= '0;
      pole_code_q  <= '0;
      fe_pole_q    <= '0;
      ta_detect_q  <= 1'b0;
      ta_quiet_q   <= 1'b0;
      ta_held_q    <= 1'b0;
      gate_rise_q  <= 1'b0;
      err_marked   <= '0;
    end else begin
      valid_line   <= {valid_line[0], adc_valid};
      settle       <= (settle == '1) ? settle : settle + 2'd1;
      offset_acc_q <= offset_acc;
      ta_run_q     <= ta_run;
      ta_active_q  <= ta_active;
      pole_ta_q    <= set.zone.pole_ta;
      pole_code_q  <= set.zone.pole_code;
      fe_pole_q    <= fe_pole;
      ta_detect_q  <= ta_detect;
      ta_quiet_q   <= ta_quiet;
      ta_held_q    <= ta_held;
      gate_rise_q  <= gate_rise;
      err_marked   <= lane_mark;
    end
  end

  // Assertions
  assert_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (settle == '1) |-> (dfe_valid == valid_line[1]));

  assert_offset_no_wrap_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    (step_live && !flush && step >= 0) |=> (offset_acc >= offset_acc_q));

  assert_offset_no_wrap_down :
  assert property (@(posedge clk) disable iff (!rst_n)
    (step_live && !flush && step < 0) |=> (offset_acc <= offset_acc_q));

  assert_offset_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!step_live && !flush) |=> (offset_acc == offset_acc_q));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_unmarked
    assert_offset_sum_unmarked :
    assert property (@(posedge clk) disable iff (!rst_n) err_marked[lane] |-> (err_q[lane] == '0));
  end

  assert_started_in_gate :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> gate_q);

  assert_asperity_erase_in_active :
  assert property (@(posedge clk) disable iff (!rst_n) ta_erase |-> ta_active);

  assert_asperity_pole :
  assert property (@(posedge clk) disable iff (!rst_n) ta_active |-> (fe_pole == pole_ta_q));

  assert_asperity_rises_on_detect :
  assert property (@(posedge clk) disable iff (!rst_n) (ta_active && !ta_active_q) |-> ta_detect_q);

  assert_asperity_releases_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!ta_active && ta_active_q && ta_run_q) |-> (ta_quiet_q && ta_held_q));

  assert_asperity_ends_with_gate :
  assert property (@(posedge clk) disable iff (!rst_n) !ta_run_q |-> !ta_active);

  assert_asperity_quiet_count_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !ta_active |-> (ta_quiet_count == '0));

  assert_pole_normal_after_gate_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    (gate_rise_q && ta_run_q && !ta_active) |-> (fe_pole == pole_code_q));

  assert_servo_held :
  assert property (@(posedge clk) disable iff (!rst_n) (srv_hold && !flush) |=> $stable(
      offset_acc
  ) && $stable(
      fe_pole
  ) && $stable(
      ta_active
  ) && $stable(
      step_count
  ) && $stable(
      retrip_count
  ) && $stable(
      step_flag
  ) && $stable(
      return_flag
  ));

  assert_secondary_muted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mute && !srv_hold) |=> !ta_active && !ta_erase && (dfe_erasure == '0) &&
      (fe_pole == pole_code_q));

  assert_secondary_held :
  assert property (@(posedge clk) disable iff (!rst_n) sec_hold |=> !err_live);

  assert_primary_role :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((CFG.readers < 2) || (READER == 32'(set.zone.primary))) |-> !secondary);

  assert_pole_steps_one_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fe_pole != fe_pole_q && fe_pole != pole_ta_q && fe_pole != pole_code_q) |->
      ((fe_pole == fe_pole_q + POLE_W'(1)) || (fe_pole == fe_pole_q - POLE_W'(1))));
`endif

endmodule
