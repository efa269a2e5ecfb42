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
