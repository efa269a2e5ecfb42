// Offset and asymmetry front end unit testbench

module tb_dfe;
  import dsg_pkg::*;

  localparam int unsigned BUILDS = 2;
  localparam int unsigned LARGE = 0;
  localparam int unsigned SMALL = 1;
  localparam int unsigned OFFSET_W = 24;
  localparam int unsigned WATCHDOG_CLOCKS = 100000;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned EQ_DELAY = 4;

  // Clock, reset and watchdog
  logic clk;
  logic rst_n;
  int unsigned clocks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("tb_dfe: watchdog expired after %0d clocks", clocks);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Stimulus and results of both builds at the widest size
  dsg_set_t                                 set_in     [BUILDS];
  logic                                     set_load   [BUILDS];
  logic                                     fallback   [BUILDS];
  dsg_loop_ctl_t                            loop_ctl   [BUILDS];
  logic                                     adc_valid  [BUILDS];
  logic          [MAX_LANES-1:0][ADC_W-1:0] adc_sample [BUILDS];
  logic                                     eq_valid   [BUILDS];
  logic          [MAX_LANES-1:0][ERR_W-1:0] eq_err     [BUILDS];
  logic          [MAX_LANES-1:0]            eq_erasure [BUILDS];
  logic                                     dfe_valid  [BUILDS];
  logic          [MAX_LANES-1:0][SMP_W-1:0] dfe_sample [BUILDS];
  logic          [MAX_LANES-1:0]            dfe_erasure[BUILDS];
  logic          [   POLE_W-1:0]            fe_pole    [BUILDS];
  logic                                     ta_active  [BUILDS];
  logic                                     ta_erase   [BUILDS];
  logic          [ OFFSET_W-1:0]            offset_acc [BUILDS];
  int unsigned                              lanes_of   [BUILDS];
  logic                                     gate_rise  [BUILDS];

  assign lanes_of[LARGE]   = DSG_LARGE.lanes;
  assign lanes_of[SMALL]   = DSG_SMALL.lanes;
  assign offset_acc[LARGE] = u_large.offset_acc;
  assign offset_acc[SMALL] = u_small.offset_acc;
  assign gate_rise[LARGE]  = u_large.gate_rise;
  assign gate_rise[SMALL]  = u_small.gate_rise;

  dsg_dfe #(
      .CFG(DSG_LARGE)
  ) u_large (
      .clk        (clk),
      .rst_n      (rst_n),
      .set        (set_in[LARGE]),
      .set_load   (set_load[LARGE]),
      .loop_ctl   (loop_ctl[LARGE]),
      .srv_hold   (1'b0),
      .fallback   (fallback[LARGE]),
      .adc_valid  (adc_valid[LARGE]),
      .adc_sample (adc_sample[LARGE][DSG_LARGE.lanes-1:0]),
      .eq_valid   (eq_valid[LARGE]),
      .eq_err     (eq_err[LARGE][DSG_LARGE.lanes-1:0]),
      .eq_erasure (eq_erasure[LARGE][DSG_LARGE.lanes-1:0]),
      .dfe_valid  (dfe_valid[LARGE]),
      .dfe_sample (dfe_sample[LARGE][DSG_LARGE.lanes-1:0]),
      .dfe_erasure(dfe_erasure[LARGE][DSG_LARGE.lanes-1:0]),
      .fe_pole    (fe_pole[LARGE]),
      .ta_active  (ta_active[LARGE]),
      .ta_erase   (ta_erase[LARGE])
  );

  dsg_dfe #(
      .CFG(DSG_SMALL)
  ) u_small (
      .clk        (clk),
      .rst_n      (rst_n),
      .set        (set_in[SMALL]),
      .set_load   (set_load[SMALL]),
      .loop_ctl   (loop_ctl[SMALL]),
      .srv_hold   (1'b0),
      .fallback   (fallback[SMALL]),
      .adc_valid  (adc_valid[SMALL]),
      .adc_sample (adc_sample[SMALL][DSG_SMALL.lanes-1:0]),
      .eq_valid   (eq_valid[SMALL]),
      .eq_err     (eq_err[SMALL][DSG_SMALL.lanes-1:0]),
      .eq_erasure (eq_erasure[SMALL][DSG_SMALL.lanes-1:0]),
      .dfe_valid  (dfe_valid[SMALL]),
      .dfe_sample (dfe_sample[SMALL][DSG_SMALL.lanes-1:0]),
      .dfe_erasure(dfe_erasure[SMALL][DSG_SMALL.lanes-1:0]),
      .fe_pole    (fe_pole[SMALL]),
      .ta_active  (ta_active[SMALL]),
      .ta_erase   (ta_erase[SMALL])
  );

  int errors;

  task automatic fail(input string what);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("tb_dfe: mismatch at %0t: %s", $time, what);
    end
  endtask

  task automatic idle(input int b);
    set_load[b]   = 1'b0;
    fallback[b]   = 1'b0;
    loop_ctl[b]   = '0;
    adc_valid[b]  = 1'b0;
    adc_sample[b] = '0;
    eq_valid[b]   = 1'b0;
    eq_err[b]     = '0;
    eq_erasure[b] = '0;
  endtask

  task automatic next_clock();
    @(posedge clk);
    #1;
  endtask

  // Load a zone with the given asymmetry coefficient and loop shifts
  task automatic load_zone(input int b, input int asym, input int acquire, input int track,
                           input int gear);
    set_in[b] = '0;
    set_in[b].valid = 1'b1;
    set_in[b].zone.asym_a = 8'(asym);
    set_in[b].zone.dfe_acq = SHIFT_W'(acquire);
    set_in[b].zone.dfe_trk = SHIFT_W'(track);
    set_in[b].zone.eq_gear = GEAR_W'(gear);
    set_in[b].zone.pole_code = POLE_W'(b + 5);
    set_load[b] = 1'b1;
    next_clock();
    set_load[b] = 1'b0;
  endtask

  // Expected output from the stated formula with a zero offset
  function automatic int corrected(input int x, input int asym);
    int value;
    value = (32 * x - ((asym * x * x) >>> 7) + 8) >>> 4;
    if (value > 127) value = 127;
    if (value < -128) value = -128;
    return value;
  endfunction

  // Asymmetry correction and latency with the loop idle
  task automatic check_transfer(input int b, input int asym);
    int unsigned lanes;
    int samples[$];
    logic valids[$];
    lanes = lanes_of[b];
    $display("tb_dfe: transfer check, %0d lanes, a = %0d", lanes, asym);
    idle(b);
    load_zone(b, asym, 4, 8, 100);
    for (int clock = 0; clock < 300; clock++) begin
      adc_valid[b] = 1'($urandom_range(3) != 0);
      valids.push_back(adc_valid[b]);
      for (int lane = 0; lane < int'(lanes); lane++) begin
        int value;
        value = $urandom_range(63) - 32;
        adc_sample[b][lane] = ADC_W'(value);
        samples.push_back(value);
      end
      #1;
      if (clock >= 2) begin
        if (dfe_valid[b] !== valids[clock-2]) begin
          fail($sformatf("dfe_valid in clock %0d is not the port valid two clocks earlier", clock));
        end
        for (int lane = 0; lane < int'(lanes); lane++) begin
          int x;
          int expected;
          int index;
          index = (clock - 2) * int'(lanes) + lane;
          x = samples[index];
          if (asym == 0) begin
            expected = 2 * x;
          end else begin
            expected = corrected(x, asym);
          end
          if (int'($signed(dfe_sample[b][lane])) != expected) begin
            fail($sformatf(
                 "lane %0d x = %0d a = %0d: got %0d expected %0d",
                 lane,
                 x,
                 asym,
                 $signed(
                     dfe_sample[b][lane]
                 ),
                 expected
                 ));
          end
        end
      end
      for (int lane = 0; lane < int'(lanes); lane++) begin
        if (dfe_erasure[b][lane] !== 1'b0) fail("erasure raised");
      end
      if (ta_active[b] !== 1'b0) fail("asperity raised");
      if (fe_pole[b] !== POLE_W'(b + 5)) fail("fe_pole is not the zone's pole code");
      next_clock();
    end
    idle(b);
  endtask

  // One error pulse moves the offset after the stated latency
  task automatic check_loop_latency(input int b);
    int unsigned lanes;
    int base_output;
    int offset_start;
    lanes = lanes_of[b];
    $display("tb_dfe: loop latency check, %0d lanes", lanes);
    idle(b);
    load_zone(b, 0, 4, 4, 100);
    adc_valid[b] = 1'b1;
    for (int lane = 0; lane < int'(lanes); lane++) begin
      adc_sample[b][lane] = ADC_W'(10);
    end
    loop_ctl[b].gate = 1'b1;
    next_clock();
    loop_ctl[b].start = 1'b1;
    next_clock();
    loop_ctl[b].start = 1'b0;
    eq_valid[b] = 1'b1;
    repeat (8) next_clock();
    base_output  = int'($signed(dfe_sample[b][0]));
    offset_start = int'($signed(offset_acc[b]));
    if (base_output != 20 || offset_start != 0) begin
      fail($sformatf("idle loop moved: sample %0d offset %0d", base_output, offset_start));
    end

    // Error of 64 on every lane for one clock
    for (int lane = 0; lane < int'(lanes); lane++) begin
      eq_err[b][lane] = ERR_W'(64);
    end
    #1;
    next_clock();
    eq_err[b] = '0;
    for (int delay = 1; delay <= 8; delay++) begin
      int offset_now;
      int sample_now;
      #1;
      offset_now = int'($signed(offset_acc[b]));
      sample_now = int'($signed(dfe_sample[b][0]));
      // Step is the mean error of 64 at shift 4, which is 4 half steps
      if ((delay < 4 && offset_now != 0) || (delay >= 4 && offset_now != (4 << 16))) begin
        fail($sformatf("offset %0d clocks after the error is %0d", delay, offset_now));
      end
      if ((delay < 6 && sample_now != 20) || (delay >= 6 && sample_now != 16)) begin
        fail($sformatf("sample %0d clocks after the error is %0d", delay, sample_now));
      end
      next_clock();
    end

    // The same pulse with every lane but lane 0 marked adds lane 0 alone
    offset_start = int'($signed(offset_acc[b]));
    for (int lane = 0; lane < int'(lanes); lane++) begin
      eq_err[b][lane] = ERR_W'(64);
    end
    eq_erasure[b] = '1;
    eq_erasure[b][0] = 1'b0;
    next_clock();
    eq_err[b] = '0;
    eq_erasure[b] = '0;
    repeat (5) next_clock();
    if (int'($signed(offset_acc[b])) - offset_start != ((64 << 16) >>> (4 + $clog2(lanes)))) begin
      fail($sformatf("marked lanes moved the offset by %0d", $signed(offset_acc[b]) - offset_start
           ));
    end

    // Every lane marked leaves the offset where it is
    offset_start = int'($signed(offset_acc[b]));
    for (int lane = 0; lane < int'(lanes); lane++) begin
      eq_err[b][lane] = ERR_W'(100);
    end
    eq_erasure[b] = '1;
    repeat (10) next_clock();
    eq_err[b] = '0;
    eq_erasure[b] = '0;
    repeat (5) next_clock();
    if (int'($signed(offset_acc[b])) != offset_start) fail("marked outputs moved the offset");
    idle(b);
  endtask

  // Close the loop through a stand-in equalizer and remove a DC step
  task automatic check_dc_step(input int b);
    int unsigned lanes;
    int bits[$];
    int eq_line[$];
    int dc;
    int error_sum;
    int saved_offset;
    lanes = lanes_of[b];
    dc = 6;
    $display("tb_dfe: DC step check, %0d lanes, step of %0d ADC steps", lanes, dc);
    idle(b);
    load_zone(b, 0, 3, 6, 300);
    loop_ctl[b].gate = 1'b1;
    next_clock();
    saved_offset = int'($signed(offset_acc[b]));
    loop_ctl[b].start = 1'b1;
    for (int clock = 0; clock < 1500; clock++) begin
      int error_mean;
      adc_valid[b] = 1'b1;
      for (int lane = 0; lane < int'(lanes); lane++) begin
        int bit_value;
        bit_value = $urandom_range(1) ? 1 : -1;
        bits.push_back(bit_value);
        adc_sample[b][lane] = ADC_W'(8 * bit_value + ((clock >= 200) ? dc : 0));
      end

      // Stand-in equalizer: half the corrected sample against the known level
      eq_valid[b] = 1'b0;
      eq_err[b]   = '0;
      error_sum   = 0;
      if (clock >= 2 + EQ_DELAY) begin
        eq_valid[b] = 1'b1;
        for (int lane = 0; lane < int'(lanes); lane++) begin
          int known;
          int value;
          int index;
          index = (clock - 2 - int'(EQ_DELAY)) * int'(lanes) + lane;
          known = 8 * bits[index];
          index = (clock - int'(EQ_DELAY)) * int'(lanes) + lane;
          value = eq_line[index] - known;
          eq_err[b][lane] = ERR_W'(value);
          error_sum += value;
        end
      end
      #1;
      for (int lane = 0; lane < int'(lanes); lane++) begin
        eq_line.push_back(int'($signed(dfe_sample[b][lane])) >>> 1);
      end
      error_mean = error_sum / int'(lanes);
      if (clock == 150 && error_mean != 0) begin
        fail($sformatf("mean error %0d before the step", error_mean));
      end
      if (clock == 208 && error_mean != dc) begin
        fail($sformatf("mean error %0d just after the step", error_mean));
      end
      if (clock >= 1200 && (error_mean > 1 || error_mean < -1)) begin
        fail($sformatf("mean error %0d in clock %0d after settling", error_mean, clock));
      end
      if (clock % 250 == 0) begin
        $display("tb_dfe: clock %0d mean error %0d offset %0d", clock, error_mean, $signed
                 (offset_acc[b]) >>> 16);
      end
      next_clock();
      loop_ctl[b].start = 1'b0;
    end

    // Hold freezes the loop
    loop_ctl[b].hold = 1'b1;
    for (int lane = 0; lane < int'(lanes); lane++) begin
      eq_err[b][lane] = ERR_W'(40);
    end
    repeat (5) next_clock();
    begin
      int held;
      held = int'($signed(offset_acc[b]));
      repeat (20) next_clock();
      if (int'($signed(offset_acc[b])) != held) fail("offset moved under hold");
    end

    // Restore returns to the value saved at the gate rise
    loop_ctl[b].hold = 1'b0;
    eq_err[b] = '0;
    repeat (6) next_clock();
    loop_ctl[b].restore = 1'b1;
    next_clock();
    loop_ctl[b].restore = 1'b0;
    loop_ctl[b].gate = 1'b0;
    if (int'($signed(offset_acc[b])) != saved_offset) begin
      fail($sformatf("restore gave %0d, saved %0d", $signed(offset_acc[b]), saved_offset));
    end

    // A reload clears the offset
    set_load[b] = 1'b1;
    next_clock();
    set_load[b] = 1'b0;
    if (offset_acc[b] !== '0) fail("set_load left an offset");
    idle(b);
  endtask


  // Asperity detector, erase state and pole code against the state and pole
  // tables of the specification, with a re-trip and a gate that falls mid-asperity
  task automatic check_asperity(input int b, input bit enable, input int ta_release,
                                input int ta_hold, input int ta_retrip, input int ta_gap_step);
    localparam int CLOCKS = 1000;
    localparam int GATE_FALL = 770;
    localparam int GATE_RISE = 810;
    int unsigned lanes;
    int clock_sums[$];
    int clock_clips[$];
    int lane_clipped[$];
    int ref_active[$];
    int ref_erase[$];
    int ref_pole[$];
    int active;
    int erase;
    int quiet_count;
    int pole;
    int step_count;
    int retrip_count;
    int step_flag;
    int return_flag;
    int release_level;
    int clip_limit;
    int pole_code;
    int pole_ta;
    int hold;
    int gap;
    int releases;
    int retrip_start;
    int retrips;
    int hold_steps;
    int gap_steps;
    int active_clocks;
    lanes = lanes_of[b];
    clip_limit = 3 * int'(lanes) / 2;
    pole_code = 3;
    pole_ta = 12;
    release_level = (ta_release != 0) ? ta_release : 12;
    hold = 64 * ta_hold / int'(lanes);
    gap = 1 << (2 + ta_gap_step);
    active = 0;
    erase = 0;
    quiet_count = 0;
    pole = pole_code;
    step_count = 0;
    retrip_count = 0;
    step_flag = 0;
    return_flag = 0;
    releases = 0;
    retrip_start = -1;
    retrips = 0;
    hold_steps = 0;
    gap_steps = 0;
    active_clocks = 0;
    $display(
        "tb_dfe: asperity check, %0d lanes, detection %s, release %0d, hold %0d, retrip %0d, gap step %0d",
        lanes, enable ? "on" : "off", ta_release, ta_hold, ta_retrip, ta_gap_step);
    idle(b);
    load_zone(b, 0, 4, 8, 100);
    set_in[b].glb.ta_enable = enable;
    set_in[b].zone.ta_level = 8'd12;
    set_in[b].zone.ta_clip_count = 8'(clip_limit);
    set_in[b].zone.ta_release = 8'(ta_release);
    set_in[b].zone.ta_hold = 6'(ta_hold);
    set_in[b].zone.pole_code = POLE_W'(pole_code);
    set_in[b].zone.pole_ta = POLE_W'(pole_ta);
    set_in[b].zone.ta_retrip = 2'(ta_retrip);
    set_in[b].zone.ta_gap_step = 2'(ta_gap_step);
    for (int clock = 0; clock < CLOCKS; clock++) begin
      int offset;
      int sum;
      int clips;

      // A slow positive asperity, a bump just after its first release, and a
      // fast negative one that the gate fall ends
      offset = 0;
      if (clock >= 100 && clock < 104) offset = 20 * (clock - 99);
      else if (clock >= 104 && clock < 300) offset = (80 * (300 - clock)) / 196;
      else if (retrip_start >= 0 && clock >= retrip_start && clock < retrip_start + 12) offset = 25;
      else if (clock >= 740 && clock < 742) offset = -60 * (clock - 739);
      else if (clock >= 742 && clock < 800) offset = (-120 * (800 - clock)) / 58;
      adc_valid[b] = 1'($urandom_range(15) != 0);
      loop_ctl[b].gate = (clock >= 10 && clock < GATE_FALL) || (clock >= GATE_RISE);
      sum = 0;
      clips = 0;
      for (int lane = 0; lane < int'(lanes); lane++) begin
        int value;
        value = ($urandom_range(1) ? 8 : -8) + offset + $urandom_range(2) - 1;
        if (value > 31) value = 31;
        if (value < -32) value = -32;
        adc_sample[b][lane] = ADC_W'(value);
        if (adc_valid[b]) begin
          sum += value;
          if (value == 31 || value == -32) clips++;
        end
        lane_clipped.push_back((adc_valid[b] && (value == 31 || value == -32)) ? 1 : 0);
      end
      clock_sums.push_back(sum);
      clock_clips.push_back(clips);

      // Reference update by the window of the previous clock's samples, which
      // sits in the port register in this clock
      if (clock >= 1) begin
        int window_sum;
        int window_clips;
        int run;
        int detect;
        int quiet;
        int active_next;
        int erase_next;
        int quiet_next;
        int pole_next;
        int step_next;
        int retrip_next;
        int step_flag_next;
        int return_flag_next;
        int away;
        int interval;
        int stepping;
        window_sum   = 0;
        window_clips = 0;
        for (int back = 1; back <= 4; back++) begin
          if (clock >= back) begin
            window_sum += clock_sums[clock-back];
            window_clips += clock_clips[clock-back];
          end
        end
        if (window_sum < 0) window_sum = -window_sum;
        run    = enable && loop_ctl[b].gate;
        detect = run && ((window_sum > 12 * 4 * int'(lanes)) || (window_clips >= clip_limit));
        quiet  = !detect && (window_sum <= release_level * 4 * int'(lanes));

        // State table
        active_next = 0;
        erase_next  = 0;
        quiet_next  = 0;
        if (!run) begin
        end else if (detect) begin
          active_next = 1;
          erase_next  = 1;
        end else if (active && !quiet) begin
          active_next = 1;
          erase_next  = erase;
        end else if (active && quiet && quiet_count < hold) begin
          active_next = 1;
          quiet_next  = quiet_count + 1;
        end

        // Pole table
        away = (pole != pole_code);
        stepping = 0;
        interval = 0;
        retrip_next = 0;
        step_flag_next = 0;
        return_flag_next = 0;
        pole_next = pole_code;
        step_next = 0;
        if (active_next) begin
          pole_next = pole_ta;
          step_next = 1023;
          step_flag_next = step_flag || (!active && retrip_count > 0);
          if (!active && retrip_count > 0) retrips++;
        end else if (!run && (active || step_flag || return_flag) && away) begin
          stepping = 1;
          interval = gap;
          return_flag_next = 1;
        end else
        if (!run) begin
        end else if (active && !step_flag) begin
          retrip_next = ta_retrip * hold;
        end else if (step_flag && away) begin
          stepping = 1;
          interval = hold;
          step_flag_next = 1;
        end else begin
          retrip_next = (retrip_count > 0) ? retrip_count - 1 : 0;
          step_flag_next = step_flag;
        end
        if (stepping) begin
          if (step_count + 1 >= interval) begin
            pole_next = (pole > pole_code) ? pole - 1 : pole + 1;
            step_next = 0;
            if (run) hold_steps++;
            else gap_steps++;
          end else begin
            pole_next = pole;
            step_next = (step_count + 1 > 1023) ? 1023 : step_count + 1;
          end
        end

        // Place the bump a few clocks after the first release
        if (active && !active_next && run) begin
          releases++;
          if (releases == 1) retrip_start = clock + 4;
        end
        active       = active_next;
        erase        = erase_next;
        quiet_count  = quiet_next;
        pole         = pole_next;
        step_count   = step_next;
        retrip_count = retrip_next;
        step_flag    = step_flag_next;
        return_flag  = return_flag_next;
      end
      ref_active.push_back(active);
      ref_erase.push_back(erase);
      ref_pole.push_back(pole);
      #1;

      // The state of this clock's update shows in the next clock
      if (clock >= 20) begin
        if (int'(ta_active[b]) != ref_active[clock-1]) begin
          fail($sformatf(
               "ta_active in clock %0d is %0d, expected %0d",
               clock,
               ta_active[b],
               ref_active[clock-1]
               ));
        end
        if (int'(ta_erase[b]) != ref_erase[clock-1]) begin
          fail($sformatf(
               "ta_erase in clock %0d is %0d, expected %0d", clock, ta_erase[b], ref_erase[clock-1]
               ));
        end
        if (int'(fe_pole[b]) != ref_pole[clock-1]) begin
          fail($sformatf(
               "fe_pole in clock %0d is %0d, expected %0d", clock, fe_pole[b], ref_pole[clock-1]));
        end
        for (int lane = 0; lane < int'(lanes); lane++) begin
          int expected;
          int index;
          index = (clock - 2) * int'(lanes) + lane;
          expected = enable && (lane_clipped[index] != 0);
          if (int'(dfe_erasure[b][lane]) != expected) begin
            fail($sformatf(
                 "erasure lane %0d in clock %0d is %0d, expected %0d",
                 lane,
                 clock,
                 dfe_erasure[b][lane],
                 expected
                 ));
          end
        end
      end
      if (ta_active[b]) active_clocks++;
      next_clock();
    end
    loop_ctl[b].gate = 1'b0;
    $display(
        "tb_dfe: asperity active in %0d clocks, %0d releases, %0d re-trips, %0d pole steps in the gate, %0d in the gap",
        active_clocks, releases, retrips, hold_steps, gap_steps);
    if (enable && active_clocks < 100) fail("asperities barely detected");
    if (enable && gap_steps == 0) fail("no pole step after the gate fall");
    if (enable && ta_retrip != 0 && hold != 0 && (retrips == 0 || hold_steps == 0)) begin
      fail("no re-trip with pole steps in the gate");
    end
    idle(b);
  endtask

  // Role of reader 0 in a zone, and the start wait, from the two-reader chapter
  function automatic bit secondary_role(input int b, input dsg_zone_t zone);
    int readers;
    readers = (b == LARGE) ? int'(DSG_LARGE.readers) : int'(DSG_SMALL.readers);
    return (readers > 1) && (zone.primary != 1'b0);
  endfunction

  function automatic int start_wait(input int b, input dsg_zone_t zone);
    int readers;
    int lanes;
    readers = (b == LARGE) ? int'(DSG_LARGE.readers) : int'(DSG_SMALL.readers);
    lanes   = int'(lanes_of[b]);
    if (readers < 2 || !zone.two_reader) return 0;
    return (int'(zone.rd_delay) + lanes - 1) / lanes;
  endfunction

  function automatic int saturate(input int value, input int low, input int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // Run one sector with reader 0 in the role that the zone gives it, against a per-clock
  // model of the sample path and the offset loop of that role
  task automatic check_role(input int b, input bit primary, input bit two_reader,
                            input int rd_delay, input int dc, input bit asperity,
                            input int fallback_from, input int fallback_to);
    localparam int CLOCKS = 1400;
    localparam int START = 20;
    localparam int GATE_FALL = CLOCKS - 30;
    localparam int RESTORE = CLOCKS - 20;
    localparam int POLE_CODE = 4;
    int unsigned lanes;
    int lane_log2;
    bit second;
    bit mute;
    int wait_clocks;
    int first_move;
    int held_offset;
    int sample_sum;
    int sample_count;
    int settled_offset;
    dsg_zone_t zone;

    // Model registers, as they are in the current clock
    int m_port_x[MAX_LANES];
    int m_port_clip[MAX_LANES];
    int m_coef;
    int m_offset_q;
    int m_sample[MAX_LANES];
    int m_erasure[MAX_LANES];
    int m_own[4][MAX_LANES];
    int m_own_erasure[4][MAX_LANES];
    bit m_gate_q;
    bit m_started;
    int m_gear;
    bit m_err_live;
    int m_err_sum;
    int m_err_shift;
    bit m_group_live;
    int m_group_sum;
    int m_group_shift;
    bit m_step_live;
    longint m_step;
    longint m_acc;
    longint m_saved;

    lanes = lanes_of[b];
    lane_log2 = $clog2(lanes);
    idle(b);
    set_in[b] = '0;
    set_in[b].valid = 1'b1;
    set_in[b].zone.asym_a = 8'sd37;
    set_in[b].zone.sec_asym_a = -8'sd21;
    set_in[b].zone.dfe_acq = SHIFT_W'(3);
    set_in[b].zone.dfe_trk = SHIFT_W'(5);
    set_in[b].zone.eq_gear = GEAR_W'(200);
    set_in[b].zone.sec_ofs_shift = SHIFT_W'(4);
    set_in[b].zone.pole_code = POLE_W'(POLE_CODE);
    set_in[b].zone.pole_ta = POLE_W'(11);
    set_in[b].zone.ta_level = 8'd12;
    set_in[b].zone.ta_clip_count = 8'(lanes);
    set_in[b].zone.ta_release = 8'd8;
    set_in[b].zone.ta_hold = 6'd2;
    set_in[b].zone.two_reader = two_reader;
    set_in[b].zone.primary = primary;
    set_in[b].zone.rd_delay = RD_DELAY_W'(rd_delay);
    set_in[b].glb.ta_enable = asperity;
    zone = set_in[b].zone;
    second = secondary_role(b, zone);
    mute = second && !two_reader;
    wait_clocks = start_wait(b, zone);
    $display(
        "tb_dfe: role check, %0d lanes, primary %0d, two_reader %0d, rd_delay %0d: %s role, wait %0d, DC %0d, fallback %0d to %0d",
        lanes, primary, two_reader, rd_delay, second ? "secondary" : "primary", wait_clocks, dc,
        fallback_from, fallback_to);

    // The model starts from the registers after a set load
    set_load[b] = 1'b1;
    next_clock();
    set_load[b] = 1'b0;
    repeat (8) next_clock();
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      m_port_x[lane] = 0;
      m_port_clip[lane] = 0;
      m_sample[lane] = int'($signed(dfe_sample[b][lane]));
      m_erasure[lane] = 0;
      for (int k = 0; k < 4; k++) begin
        m_own[k][lane] = m_sample[lane];
        m_own_erasure[k][lane] = 0;
      end
    end
    m_coef = second ? -21 : 37;
    m_acc = 0;
    m_saved = 0;
    m_offset_q = -8;
    m_gate_q = 0;
    m_started = 0;
    m_gear = 0;
    m_err_live = 0;
    m_group_live = 0;
    m_step_live = 0;
    m_err_sum = 0;
    m_group_sum = 0;
    m_step = 0;
    m_err_shift = 0;
    m_group_shift = 0;
    first_move = -1;
    held_offset = 0;
    sample_sum = 0;
    sample_count = 0;
    settled_offset = 0;

    for (int clock = 0; clock < CLOCKS; clock++) begin
      bit gate;
      bit start;
      bit hold;
      bit restore;
      bit gate_rise;
      bit en;
      int lane_err[MAX_LANES];
      int shift;
      int asperity_offset;
      int err_total;
      int next_sample[MAX_LANES];
      int next_erasure[MAX_LANES];
      longint wide;
      longint acc_before;

      // Inputs of this clock
      gate = (clock >= 10) && (clock < GATE_FALL);
      start = (clock == START);
      hold = (clock > START + 12) && ($urandom_range(99) < 3);
      restore = (clock == RESTORE);
      loop_ctl[b] = '0;
      loop_ctl[b].gate = gate;
      loop_ctl[b].start = start;
      loop_ctl[b].hold = hold;
      loop_ctl[b].restore = restore;
      fallback[b] = (clock >= fallback_from) && (clock < fallback_to);
      asperity_offset = (asperity && clock >= 300 && clock < 340) ? 30 : 0;
      adc_valid[b] = 1'b1;
      for (int lane = 0; lane < int'(lanes); lane++) begin
        int value;
        // Every lane high around the start, so that the first update has a known sign
        if (clock >= START - 10 && clock <= START + 12) begin
          value = 8 + dc;
        end else begin
          value = ($urandom_range(1) ? 8 : -8) + dc + int'($urandom_range(2)) - 1;
        end
        value += asperity_offset;
        adc_sample[b][lane] = ADC_W'(saturate(value, -32, 31));
      end
      eq_valid[b] = (clock <= START + 12) || ($urandom_range(9) != 0);
      for (int lane = 0; lane < int'(lanes); lane++) begin
        eq_err[b][lane] = ERR_W'(int'($urandom_range(60)) - 30);
        eq_erasure[b][lane] = ($urandom_range(19) == 0);
      end
      #1;

      // Outputs of this clock
      if (int'($signed(offset_acc[b])) != int'(m_acc)) begin
        fail($sformatf(
             "offset_acc in clock %0d is %0d, expected %0d", clock, $signed(offset_acc[b]), m_acc));
      end
      for (int lane = 0; lane < int'(lanes); lane++) begin
        if (int'($signed(dfe_sample[b][lane])) != m_sample[lane]) begin
          fail($sformatf(
               "dfe_sample lane %0d in clock %0d is %0d, expected %0d",
               lane,
               clock,
               $signed(
                   dfe_sample[b][lane]
               ),
               m_sample[lane]
               ));
        end
        if (int'(dfe_erasure[b][lane]) != m_erasure[lane]) begin
          fail($sformatf(
               "dfe_erasure lane %0d in clock %0d is %0d, expected %0d",
               lane,
               clock,
               dfe_erasure[b][lane],
               m_erasure[lane]
               ));
        end
      end
      if (mute || !asperity) begin
        if (ta_active[b] !== 1'b0 || ta_erase[b] !== 1'b0) begin
          fail($sformatf("asperity outputs raised in clock %0d", clock));
        end
        if (fe_pole[b] !== POLE_W'(POLE_CODE)) begin
          fail($sformatf("fe_pole in clock %0d is %0d, expected the pole code", clock, fe_pole[b]));
        end
      end
      if (first_move < 0 && m_acc != 0) first_move = clock;
      if (clock == GATE_FALL) settled_offset = int'(m_acc >>> 16);
      if (clock == fallback_from + 5) held_offset = int'(m_acc);
      if (second && clock == fallback_to && fallback_to > fallback_from &&
          m_acc != longint'(held_offset)) begin
        fail("offset moved while the fallback was in force");
      end
      if (clock >= GATE_FALL - 300 && clock < GATE_FALL) begin
        for (int lane = 0; lane < int'(lanes); lane++) sample_sum += m_sample[lane];
        sample_count += int'(lanes);
      end

      // Loop control copies
      gate_rise = gate && !m_gate_q;
      en = eq_valid[b] && gate && m_started && (m_gear >= wait_clocks) && !hold &&
          !(second && (fallback[b] || !two_reader));
      shift = second ? 4 : ((m_gear >= 200) ? 5 : 3);
      for (int lane = 0; lane < int'(lanes); lane++) begin
        if (second) begin
          lane_err[lane] = m_own_erasure[3][lane] ? 0 : m_own[3][lane];
        end else begin
          lane_err[lane] = eq_erasure[b][lane] ? 0 : int'($signed(eq_err[b][lane]));
        end
      end

      // Offset accumulator and its saved copy
      acc_before = m_acc;
      if (set_load[b]) begin
        m_saved = 0;
      end else if (gate_rise) begin
        m_saved = m_acc;
      end
      if (restore) begin
        m_acc = m_saved;
      end else if (m_step_live) begin
        wide = m_acc + m_step;
        m_acc = (wide > 64'sd8388607) ? 64'sd8388607 : (wide < -64'sd8388608) ? -64'sd8388608 : wide;
      end

      // Loop pipeline
      m_step_live = m_group_live && !restore;
      m_step = (longint'(m_group_sum) <<< 16) >>> (m_group_shift + lane_log2);
      m_group_live = m_err_live && !restore;
      m_group_sum = m_err_sum;
      m_group_shift = m_err_shift;
      err_total = 0;
      for (int lane = 0; lane < int'(lanes); lane++) err_total += lane_err[lane];
      m_err_live  = en && !restore;
      m_err_sum   = err_total;
      m_err_shift = shift;

      // Sample path
      for (int lane = 0; lane < int'(lanes); lane++) begin
        int x;
        int corrected;
        x = m_port_x[lane];
        corrected = 32 * x - ((m_coef * x * x) >>> 7) - m_offset_q;
        next_sample[lane] = saturate(corrected >>> 4, -128, 127);
        next_erasure[lane] = asperity && !mute && m_port_clip[lane];
      end
      for (int lane = 0; lane < int'(lanes); lane++) begin
        for (int k = 3; k > 0; k--) begin
          m_own[k][lane] = m_own[k-1][lane];
          m_own_erasure[k][lane] = m_own_erasure[k-1][lane];
        end
        m_own[0][lane] = m_sample[lane];
        m_own_erasure[0][lane] = m_erasure[lane];
        m_sample[lane] = next_sample[lane];
        m_erasure[lane] = next_erasure[lane];
        m_port_x[lane] = int'($signed(adc_sample[b][lane]));
        m_port_clip[lane] = (m_port_x[lane] == 31 || m_port_x[lane] == -32);
      end
      m_offset_q = int'(acc_before >>> 12) - 8;
      m_coef = second ? -21 : 37;
      m_started = gate && (m_started || start);
      m_gear = start ? 1 : ((m_gear < 65535) ? m_gear + 1 : m_gear);
      m_gate_q = gate;
      next_clock();
    end

    // Outcome of the sector
    $display("tb_dfe: first offset move in clock %0d, offset %0d half steps, mean sample %0d/%0d",
             first_move, settled_offset, sample_sum, sample_count);
    if (mute) begin
      if (first_move >= 0) fail("the held secondary moved its offset");
    end else if (second && fallback_from <= START && fallback_to > START) begin
      if (first_move >= 0 && first_move < fallback_to) fail("offset moved under the fallback");
    end else if (second) begin
      // With eq_valid high and no hold after the start, the first update is the error of
      // the first started clock that has waited, and shows four clocks later
      int expected_move;
      expected_move = START + ((wait_clocks > 1) ? wait_clocks : 1) + 4;
      if (first_move != expected_move) begin
        fail($sformatf("first offset move in clock %0d, expected %0d", first_move, expected_move));
      end
      if (dc != 0 && (sample_sum > sample_count || sample_sum < -sample_count)) begin
        fail($sformatf("mean sample %0d/%0d did not settle to 0", sample_sum, sample_count));
      end
    end
    idle(b);
  endtask

  // Raise the gate in the first clock after a reset
  // The rise detector must see it, as it would any later rise.
  task automatic check_gate_after_reset(input int b);
    $display("tb_dfe: gate raised in the first clock after reset");
    idle(b);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    loop_ctl[b].gate = 1'b1;
    #1;
    if (gate_rise[b] !== 1'b1) fail("gate rise missed in the first clock after reset");
    next_clock();
    if (gate_rise[b] !== 1'b0) fail("gate rise seen twice");
    loop_ctl[b].gate = 1'b0;
    #1;
    if (gate_rise[b] !== 1'b0) fail("gate rise seen on a fall");
    next_clock();
    idle(b);
  endtask

  initial begin
    errors = 0;
    clocks = 0;
    for (int b = 0; b < int'(BUILDS); b++) begin
      idle(b);
      set_in[b] = '0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int b = 0; b < int'(BUILDS); b++) begin
      check_transfer(b, 0);
      check_transfer(b, 37);
      check_transfer(b, -101);
      check_loop_latency(b);
      check_dc_step(b);
      check_asperity(b, 1'b1, 8, 2, 3, 1);
      check_asperity(b, 1'b1, 8, 2, 0, 0);
      check_asperity(b, 1'b1, 0, 0, 1, 3);
      check_asperity(b, 1'b0, 8, 2, 3, 1);
      check_gate_after_reset(b);
    end

    // Reader roles of the two-reader chapter
    check_role(LARGE, 1'b1, 1'b0, 9, 5, 1'b1, 0, 0);
    check_role(LARGE, 1'b1, 1'b1, 0, 5, 1'b0, 0, 0);
    check_role(LARGE, 1'b1, 1'b1, 13, -4, 1'b0, 500, 700);
    check_role(LARGE, 1'b1, 1'b1, 3, 3, 1'b0, 15, 1300);
    check_role(LARGE, 1'b0, 1'b1, 9, 2, 1'b0, 500, 700);
    check_role(LARGE, 1'b0, 1'b0, 15, 2, 1'b0, 0, 0);
    check_role(SMALL, 1'b1, 1'b1, 15, 2, 1'b0, 500, 700);

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("tb_dfe: %0d mismatches", errors);
      $display("TEST FAILED");
      $fatal(1, "tb_dfe");
    end
  end

endmodule
