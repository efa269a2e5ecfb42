// Equalizer unit testbench

module tb_eq;
  import dsg_pkg::*;

  localparam int unsigned BUILDS = 2;
  localparam int unsigned LARGE = 0;
  localparam int unsigned SMALL = 1;
  localparam int unsigned ACC_W = 24;
  localparam int unsigned WATCHDOG_CLOCKS = 400000;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned SET_FIELDS = 11;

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
      $display("tb_eq: watchdog expired after %0d clocks", clocks);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Stimulus and results of both builds at the widest size
  dsg_set_t                                 set_in        [BUILDS];
  logic                                     set_load      [BUILDS];
  dsg_loop_ctl_t                            loop_ctl      [BUILDS];
  logic                                     ta_active     [BUILDS];
  logic                                     ta_erase      [BUILDS];
  logic                                     dfe_valid     [BUILDS];
  logic          [MAX_LANES-1:0][SMP_W-1:0] dfe_sample    [BUILDS];
  logic          [MAX_LANES-1:0]            dfe_erasure   [BUILDS];
  logic          [MAX_LANES-1:0][SMP_W-1:0] sec_sample    [BUILDS];
  logic          [MAX_LANES-1:0]            sec_erasure   [BUILDS];
  logic                                     fallback_start[BUILDS];
  logic                                     fallback      [BUILDS];
  logic          [MAX_LANES-1:0]            ref_valid     [BUILDS];
  logic          [MAX_LANES-1:0][ EQ_W-1:0] ref_level     [BUILDS];
  logic                                     ref_preamble  [BUILDS];
  logic                                     read_gate     [BUILDS];
  logic                                     eq_valid      [BUILDS];
  logic          [MAX_LANES-1:0][ EQ_W-1:0] eq_sample     [BUILDS];
  logic          [MAX_LANES-1:0][ EQ_W-1:0] eq_level      [BUILDS];
  logic          [MAX_LANES-1:0][ERR_W-1:0] eq_err        [BUILDS];
  logic          [MAX_LANES-1:0]            eq_erasure    [BUILDS];
  logic          [ MAX_TAPS-1:0][ACC_W-1:0] acc           [BUILDS];
  logic                                     tone          [BUILDS];
  logic                                     runaway       [BUILDS];
  int unsigned                              lanes_of      [BUILDS];
  int unsigned                              taps_of       [BUILDS];

  assign lanes_of[LARGE] = DSG_LARGE.lanes;
  assign lanes_of[SMALL] = DSG_SMALL.lanes;
  assign taps_of[LARGE]  = DSG_LARGE.taps;
  assign taps_of[SMALL]  = DSG_SMALL.taps;

  dsg_eq #(
      .CFG(DSG_LARGE)
  ) u_large (
      .clk           (clk),
      .rst_n         (rst_n),
      .set           (set_in[LARGE]),
      .set_load      (set_load[LARGE]),
      .loop_ctl      (loop_ctl[LARGE]),
      .ta_active     (ta_active[LARGE]),
      .srv_hold      (1'b0),
      .dfe_valid     (dfe_valid[LARGE]),
      .dfe_sample    (dfe_sample[LARGE][DSG_LARGE.lanes-1:0]),
      .dfe_erasure   (dfe_erasure[LARGE][DSG_LARGE.lanes-1:0]),
      .sec_sample    (sec_sample[LARGE][DSG_LARGE.lanes-1:0]),
      .sec_erasure   (sec_erasure[LARGE][DSG_LARGE.lanes-1:0]),
      .fallback_start(fallback_start[LARGE]),
      .fallback      (fallback[LARGE]),
      .ta_erase      (ta_erase[LARGE]),
      .read_gate     (read_gate[LARGE]),
      .ref_valid     (ref_valid[LARGE][DSG_LARGE.lanes-1:0]),
      .ref_level     (ref_level[LARGE][DSG_LARGE.lanes-1:0]),
      .ref_preamble  (ref_preamble[LARGE]),
      .eq_valid      (eq_valid[LARGE]),
      .eq_sample     (eq_sample[LARGE][DSG_LARGE.lanes-1:0]),
      .eq_level      (eq_level[LARGE][DSG_LARGE.lanes-1:0]),
      .eq_err        (eq_err[LARGE][DSG_LARGE.lanes-1:0]),
      .eq_erasure    (eq_erasure[LARGE][DSG_LARGE.lanes-1:0])
  );

  dsg_eq #(
      .CFG(DSG_SMALL)
  ) u_small (
      .clk           (clk),
      .rst_n         (rst_n),
      .set           (set_in[SMALL]),
      .set_load      (set_load[SMALL]),
      .loop_ctl      (loop_ctl[SMALL]),
      .ta_active     (ta_active[SMALL]),
      .srv_hold      (1'b0),
      .dfe_valid     (dfe_valid[SMALL]),
      .dfe_sample    (dfe_sample[SMALL][DSG_SMALL.lanes-1:0]),
      .dfe_erasure   (dfe_erasure[SMALL][DSG_SMALL.lanes-1:0]),
      .sec_sample    (sec_sample[SMALL][DSG_SMALL.lanes-1:0]),
      .sec_erasure   (sec_erasure[SMALL][DSG_SMALL.lanes-1:0]),
      .fallback_start(fallback_start[SMALL]),
      .fallback      (fallback[SMALL]),
      .ta_erase      (ta_erase[SMALL]),
      .read_gate     (read_gate[SMALL]),
      .ref_valid     (ref_valid[SMALL][DSG_SMALL.lanes-1:0]),
      .ref_level     (ref_level[SMALL][DSG_SMALL.lanes-1:0]),
      .ref_preamble  (ref_preamble[SMALL]),
      .eq_valid      (eq_valid[SMALL]),
      .eq_sample     (eq_sample[SMALL][DSG_SMALL.lanes-1:0]),
      .eq_level      (eq_level[SMALL][DSG_SMALL.lanes-1:0]),
      .eq_err        (eq_err[SMALL][DSG_SMALL.lanes-1:0]),
      .eq_erasure    (eq_erasure[SMALL][DSG_SMALL.lanes-1:0])
  );

  // Guard flags and tap accumulators seen from outside
  assign tone[LARGE]    = u_large.tone;
  assign tone[SMALL]    = u_small.tone;
  assign runaway[LARGE] = u_large.runaway;
  assign runaway[SMALL] = u_small.runaway;

  for (genvar i = 0; i < MAX_TAPS; i++) begin : g_acc
    if (i < DSG_LARGE.taps) begin : g_large
      assign acc[LARGE][i] = u_large.acc[i];
    end else begin : g_large_none
      assign acc[LARGE][i] = '0;
    end
    if (i < DSG_SMALL.taps) begin : g_small
      assign acc[SMALL][i] = u_small.acc[i];
    end else begin : g_small_none
      assign acc[SMALL][i] = '0;
    end
  end

  // Secondary tap accumulators of the large build, for the two-reader vectors only
  logic [MAX_TAPS-1:0][ACC_W-1:0] acc_sec;
  bit sec_visible;
`ifdef TB_EQ_SECONDARY
`ifndef TB_EQ_SECONDARY_ACC
  `define TB_EQ_SECONDARY_ACC u_large.acc_s
`endif
  assign sec_visible = 1'b1;
  for (genvar i = 0; i < MAX_TAPS; i++) begin : g_acc_sec
    if (i < DSG_LARGE.taps) begin : g_tap
      assign acc_sec[i] = `TB_EQ_SECONDARY_ACC[i];
    end else begin : g_none
      assign acc_sec[i] = '0;
    end
  end
`else
  assign sec_visible = 1'b0;
  assign acc_sec = '0;
`endif

  int errors;
  string vec_dir;

  // Drive every input of one build to its idle value
  task automatic idle(input int b);
    set_load[b]    = 1'b0;
    loop_ctl[b]    = '0;
    ta_active[b]   = 1'b0;
    ta_erase[b]    = 1'b0;
    dfe_valid[b]   = 1'b0;
    dfe_sample[b]  = '0;
    dfe_erasure[b] = '0;
    sec_sample[b]  = '0;
    sec_erasure[b] = '0;
    fallback_start[b] = 1'b0;
    fallback[b]    = 1'b0;
    ref_valid[b]   = '0;
    ref_level[b]   = '0;
    ref_preamble[b] = 1'b0;
    read_gate[b]   = 1'b1;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic fail(input string what);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("tb_eq: mismatch at %0t: %s", $time, what);
    end
  endtask

  // Nearest target level, ties to the smaller magnitude, zero to the positive level
  function automatic int nearest_level(input dsg_zone_t zone, input int value);
    int best;
    int best_distance;
    best = 0;
    best_distance = 1 << 20;
    for (int bits = 0; bits < 8; bits++) begin
      int level;
      int distance;
      level = int'($signed(target_level(zone.target_g0, zone.target_g1, zone.target_g2, 3'(bits))));
      distance = (value > level) ? value - level : level - value;
      if ((distance < best_distance) ||
          ((distance == best_distance) && ((level < 0 ? -level : level) < (best < 0 ? -best : best))) ||
          ((distance == best_distance) && (level == -best) && (level > 0))) begin
        best = level;
        best_distance = distance;
      end
    end
    return best;
  endfunction

  function automatic dsg_set_t identity_set(input int unsigned taps, input int g0, input int g1,
                                            input int g2);
    dsg_set_t set_value;
    set_value = '0;
    set_value.valid = 1'b1;
    set_value.zone.target_g0 = TGT_W'(g0);
    set_value.zone.target_g1 = TGT_W'(g1);
    set_value.zone.target_g2 = TGT_W'(g2);
    set_value.zone.tap_init[(taps-1)/2] = TAP_W'(256);
    set_value.zone.eq_mu_acq = 4'd2;
    set_value.zone.eq_mu_trk = 4'd2;
    return set_value;
  endfunction

  // Identity equalizer: the center tap at one passes samples through
  task automatic check_identity(input int b, input int g0, input int g1, input int g2);
    int unsigned lanes;
    int unsigned taps;
    int stream[$];
    int center;
    logic [MAX_LANES-1:0] ref_valid_now;
    logic [MAX_LANES-1:0][EQ_W-1:0] ref_level_now;
    lanes  = lanes_of[b];
    taps   = taps_of[b];
    center = (taps - 1) / 2;
    $display("tb_eq: identity check, %0d lanes, %0d taps, target (%0d, %0d, %0d)", lanes, taps, g0,
             g1, g2);
    idle(b);
    set_in[b]   = identity_set(taps, g0, g1, g2);
    set_load[b] = 1'b1;
    @(posedge clk);
    #1;
    set_load[b] = 1'b0;
    for (int clock = 0; clock < 400; clock++) begin
      ref_valid_now = ref_valid[b];
      ref_level_now = ref_level[b];
      dfe_valid[b]  = 1'b1;
      for (int lane = 0; lane < int'(lanes); lane++) begin
        int value;
        value = $urandom_range(127) - 64;
        dfe_sample[b][lane] = SMP_W'(value);
        stream.push_back(value);
        ref_valid[b][lane] = 1'($urandom_range(1));
        ref_level[b][lane] = EQ_W'($urandom_range(127) - 64);
      end
      #1;
      if (clock >= 8) begin
        if (eq_valid[b] !== 1'b1) fail("eq_valid low in the identity check");
        for (int lane = 0; lane < int'(lanes); lane++) begin
          int index;
          int expected;
          int level;
          int reference;
          index = (clock - 4) * int'(lanes) + lane - center;
          expected = stream[index];
          level = nearest_level(set_in[b].zone, expected);
          reference = ref_valid_now[lane] ? int'($signed(ref_level_now[lane])) : level;
          if (int'($signed(eq_sample[b][lane])) != expected) begin
            fail($sformatf(
                 "identity sample lane %0d got %0d expected %0d",
                 lane,
                 $signed(
                     eq_sample[b][lane]
                 ),
                 expected
                 ));
          end
          if (int'($signed(eq_level[b][lane])) != level) begin
            fail($sformatf(
                 "identity level lane %0d for %0d got %0d expected %0d",
                 lane,
                 expected,
                 $signed(
                     eq_level[b][lane]
                 ),
                 level
                 ));
          end
          if (int'($signed(eq_err[b][lane])) != expected - reference) begin
            fail($sformatf(
                 "identity error lane %0d got %0d expected %0d",
                 lane,
                 $signed(
                     eq_err[b][lane]
                 ),
                 expected - reference
                 ));
          end
        end
      end
      for (int i = 0; i < int'(taps); i++) begin
        if (acc[b][i] !== (ACC_W'($signed(set_in[b].zone.tap_init[i])) <<< 14)) begin
          fail($sformatf("tap %0d moved with the gate low", i));
        end
      end
      @(posedge clk);
      #1;
    end
    idle(b);
  endtask

  // Output valid follows input valid by four clocks
  task automatic check_latency(input int b);
    logic history[$];
    $display("tb_eq: latency check, build %0d", b);
    idle(b);
    for (int clock = 0; clock < 200; clock++) begin
      dfe_valid[b] = 1'($urandom_range(1));
      history.push_back(dfe_valid[b]);
      #1;
      if (clock >= 4 && eq_valid[b] !== history[clock-4]) begin
        fail($sformatf(
             "eq_valid in clock %0d is %b, input valid four clocks earlier %b",
             clock,
             eq_valid[b],
             history[clock-4]
             ));
      end
      @(posedge clk);
      #1;
    end
    idle(b);
  endtask

  // Read an integer token
  function automatic int read_int(input int fd, input string what);
    int value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $display("tb_eq: could not read %s", what);
      $display("TEST FAILED");
      $fatal(1, "vector file");
    end
    return value;
  endfunction

  // Read one stimulus line and drive only its known levels, or none at the end
  task automatic read_ahead(input int fd, input int unsigned lanes, input int b, input bit two);
    int value;
    ref_valid[b] = '0;
    ref_level[b] = '0;
    if ($fscanf(fd, "%d", value) != 1) return;
    for (int field = 0; field < 11 + 2 * int'(lanes); field++) begin
      void'(read_int(fd, "stimulus field"));
    end
    for (int lane = 0; lane < int'(lanes); lane++) begin
      ref_valid[b][lane] = 1'(read_int(fd, "ref_valid"));
    end
    for (int lane = 0; lane < int'(lanes); lane++) begin
      ref_level[b][lane] = EQ_W'(read_int(fd, "ref_level"));
    end

    // Skip the fallback flags and the secondary input
    if (two) begin
      for (int field = 0; field < 2 + 2 * int'(lanes); field++) begin
        void'(read_int(fd, "two-reader field"));
      end
    end
  endtask

  // Replay model vectors on one build
  task automatic run_vectors(input int b, input string name, input bit two = 1'b0);
    int unsigned lanes;
    int unsigned taps;
    int sets_fd;
    int stim_fd;
    int ahead_fd;
    int exp_fd;
    dsg_set_t sets[$];
    int line;
    int code;
    lanes = lanes_of[b];
    taps = taps_of[b];
    sets_fd = $fopen({vec_dir, two ? "/sets_two.txt" : "/sets.txt"}, "r");
    stim_fd = $fopen({vec_dir, "/stim_", name, ".txt"}, "r");
    ahead_fd = $fopen({vec_dir, "/stim_", name, ".txt"}, "r");
    exp_fd = $fopen({vec_dir, "/exp_", name, ".txt"}, "r");
    if (sets_fd == 0 || stim_fd == 0 || exp_fd == 0) begin
      $display("tb_eq: vector files for the %s build are missing in %s", name, vec_dir);
      $display("TEST FAILED");
      $fatal(1, "vector files");
    end

    // Read the zone sets
    while (!$feof(
        sets_fd
    )) begin
      dsg_set_t set_value;
      int value;
      code = $fscanf(sets_fd, "%d", value);
      if (code != 1) break;
      set_value = '0;
      set_value.valid = 1'b1;
      set_value.zone.target_g0 = TGT_W'(value);
      set_value.zone.target_g1 = TGT_W'(read_int(sets_fd, "g1"));
      set_value.zone.target_g2 = TGT_W'(read_int(sets_fd, "g2"));
      set_value.zone.eq_mu_acq = SHIFT_W'(read_int(sets_fd, "eq_mu_acq"));
      set_value.zone.eq_mu_trk = SHIFT_W'(read_int(sets_fd, "eq_mu_trk"));
      set_value.zone.eq_leak = SHIFT_W'(read_int(sets_fd, "eq_leak"));
      set_value.zone.eq_gear = GEAR_W'(read_int(sets_fd, "eq_gear"));
      set_value.zone.eq_err_thresh = 8'(read_int(sets_fd, "eq_err_thresh"));
      set_value.zone.eq_err_limit = 8'(read_int(sets_fd, "eq_err_limit"));
      set_value.zone.tone_window = 8'(read_int(sets_fd, "tone_window"));
      set_value.zone.tone_miss = 6'(read_int(sets_fd, "tone_miss"));
      set_value.zone.tone_hyst = 5'(read_int(sets_fd, "tone_hyst"));
      set_value.glb.eq_freeze = 1'(read_int(sets_fd, "eq_freeze"));
      for (int i = 0; i < int'(MAX_TAPS); i++) begin
        set_value.zone.tap_init[i] = TAP_W'(read_int(sets_fd, "tap_init"));
      end
      if (two) begin
        set_value.zone.two_reader = 1'(read_int(sets_fd, "two_reader"));
        set_value.zone.primary = 1'(read_int(sets_fd, "primary"));
        set_value.zone.rd_delay = RD_DELAY_W'(read_int(sets_fd, "rd_delay"));
        for (int i = 0; i < int'(MAX_TAPS); i++) begin
          set_value.zone.comb_tap_pri[i] = TAP_W'(read_int(sets_fd, "comb_tap_pri"));
        end
        for (int i = 0; i < int'(MAX_TAPS); i++) begin
          set_value.zone.comb_tap_sec[i] = TAP_W'(read_int(sets_fd, "comb_tap_sec"));
        end
      end
      sets.push_back(set_value);
    end
    $fclose(sets_fd);
    $display("tb_eq: %0d zone sets read", sets.size());

    idle(b);
    set_in[b] = sets[0];
    apply_reset();
    line = 0;

    // Drive the known levels one clock ahead of their output, from the next line
    read_ahead(ahead_fd, lanes, b, two);
    while (1) begin
      int value;
      code = $fscanf(stim_fd, "%d", value);
      if (code != 1) break;

      // Apply this clock's stimulus
      set_in[b] = sets[value];
      set_load[b] = 1'(read_int(stim_fd, "set_load"));
      loop_ctl[b].gate = 1'(read_int(stim_fd, "gate"));
      loop_ctl[b].start = 1'(read_int(stim_fd, "start"));
      loop_ctl[b].locked = 1'(read_int(stim_fd, "locked"));
      loop_ctl[b].data_field = 1'(read_int(stim_fd, "data_field"));
      loop_ctl[b].hold = 1'(read_int(stim_fd, "hold"));
      loop_ctl[b].restore = 1'(read_int(stim_fd, "restore"));
      loop_ctl[b].tap_hold = 1'(read_int(stim_fd, "tap_hold"));
      ta_active[b] = 1'(read_int(stim_fd, "ta_active"));
      ta_erase[b] = 1'(read_int(stim_fd, "ta_erase"));
      dfe_valid[b] = 1'(read_int(stim_fd, "dfe_valid"));
      for (int lane = 0; lane < int'(lanes); lane++) begin
        dfe_erasure[b][lane] = 1'(read_int(stim_fd, "erasure"));
      end
      for (int lane = 0; lane < int'(lanes); lane++) begin
        dfe_sample[b][lane] = SMP_W'(read_int(stim_fd, "sample"));
      end
      for (int lane = 0; lane < int'(lanes); lane++) begin
        void'(read_int(stim_fd, "ref_valid"));
      end
      for (int lane = 0; lane < int'(lanes); lane++) begin
        void'(read_int(stim_fd, "ref_level"));
      end
      if (two) begin
        fallback_start[b] = 1'(read_int(stim_fd, "fallback_start"));
        fallback[b] = 1'(read_int(stim_fd, "fallback"));
        for (int lane = 0; lane < int'(lanes); lane++) begin
          sec_erasure[b][lane] = 1'(read_int(stim_fd, "sec_erasure"));
        end
        for (int lane = 0; lane < int'(lanes); lane++) begin
          sec_sample[b][lane] = SMP_W'(read_int(stim_fd, "sec_sample"));
        end
      end
      read_ahead(ahead_fd, lanes, b, two);
      #1;

      // Compare this clock's results
      begin
        int expected_valid;
        expected_valid = read_int(exp_fd, "eq_valid");
        if (int'(eq_valid[b]) != expected_valid) begin
          fail($sformatf(
               "%s line %0d eq_valid got %0d expected %0d", name, line, eq_valid[b], expected_valid
               ));
        end
        for (int lane = 0; lane < int'(lanes); lane++) begin
          int expected;
          expected = read_int(exp_fd, "eq_erasure");
          if (expected_valid != 0 && int'(eq_erasure[b][lane]) != expected) begin
            fail($sformatf("%s line %0d eq_erasure lane %0d", name, line, lane));
          end
        end
        for (int lane = 0; lane < int'(lanes); lane++) begin
          int expected;
          expected = read_int(exp_fd, "eq_sample");
          if (expected_valid != 0 && int'($signed(eq_sample[b][lane])) != expected) begin
            fail($sformatf(
                 "%s line %0d eq_sample lane %0d got %0d expected %0d",
                 name,
                 line,
                 lane,
                 $signed(
                     eq_sample[b][lane]
                 ),
                 expected
                 ));
          end
        end
        for (int lane = 0; lane < int'(lanes); lane++) begin
          int expected;
          expected = read_int(exp_fd, "eq_level");
          if (expected_valid != 0 && int'($signed(eq_level[b][lane])) != expected) begin
            fail($sformatf(
                 "%s line %0d eq_level lane %0d got %0d expected %0d",
                 name,
                 line,
                 lane,
                 $signed(
                     eq_level[b][lane]
                 ),
                 expected
                 ));
          end
        end
        for (int lane = 0; lane < int'(lanes); lane++) begin
          int expected;
          expected = read_int(exp_fd, "eq_err");
          if (expected_valid != 0 && int'($signed(eq_err[b][lane])) != expected) begin
            fail($sformatf(
                 "%s line %0d eq_err lane %0d got %0d expected %0d",
                 name,
                 line,
                 lane,
                 $signed(
                     eq_err[b][lane]
                 ),
                 expected
                 ));
          end
        end
        for (int i = 0; i < int'(taps); i++) begin
          int expected;
          expected = read_int(exp_fd, "acc");
          if (int'($signed(acc[b][i])) != expected) begin
            fail($sformatf(
                 "%s line %0d acc %0d got %0d expected %0d",
                 name,
                 line,
                 i,
                 $signed(
                     acc[b][i]
                 ),
                 expected
                 ));
          end
        end
        begin
          int expected_tone;
          int expected_runaway;
          expected_tone = read_int(exp_fd, "tone");
          expected_runaway = read_int(exp_fd, "runaway");
          if (int'(tone[b]) != expected_tone || int'(runaway[b]) != expected_runaway) begin
            fail($sformatf(
                 "%s line %0d tone %0d runaway %0d expected %0d %0d",
                 name,
                 line,
                 tone[b],
                 runaway[b],
                 expected_tone,
                 expected_runaway
                 ));
          end
        end

        // Secondary taps of the two-reader vectors
        if (two) begin
          for (int i = 0; i < int'(taps); i++) begin
            int expected;
            expected = read_int(exp_fd, "acc_sec");
            if (int'($signed(acc_sec[i])) != expected) begin
              fail($sformatf(
                   "%s line %0d acc_sec %0d got %0d expected %0d",
                   name,
                   line,
                   i,
                   $signed(
                       acc_sec[i]
                   ),
                   expected
                   ));
            end
          end
        end
      end
      line++;
      if (line % 1000 == 0) begin
        $display("tb_eq: %s build, %0d clocks compared, %0d mismatches", name, line, errors);
      end
      @(posedge clk);
      #1;
    end
    $fclose(stim_fd);
    $fclose(ahead_fd);
    $fclose(exp_fd);
    if (line == 0) begin
      $display("tb_eq: no stimulus lines for the %s build", name);
      errors++;
    end
    $display("tb_eq: %s build, %0d clocks replayed", name, line);
    idle(b);
  endtask

  // Directed checks and model vectors of the one-reader channel on both builds
  task automatic run_one_reader();
    for (int b = 0; b < int'(BUILDS); b++) begin
      check_identity(b, 8, 16, 8);
      check_identity(b, 6, 16, 10);
      check_identity(b, -5, 20, -3);
      check_identity(b, 8, 4, 16);
      check_identity(b, 3, -9, 21);
      check_identity(b, -32, 31, 0);
      check_latency(b);
    end
    if (!$value$plusargs("vec=%s", vec_dir)) begin
      $display("tb_eq: no +vec=<dir> given");
      errors++;
    end else begin
      run_vectors(LARGE, "large");
      run_vectors(SMALL, "small");
    end
  endtask

  initial begin
    errors = 0;
    clocks = 0;
    for (int b = 0; b < int'(BUILDS); b++) begin
      idle(b);
      set_in[b] = '0;
    end
    apply_reset();

    // Two-reader vectors alone on the large build, or the one-reader checks on both builds
    if ($test$plusargs("two_reader")) begin
      if (!sec_visible) begin
        $display("tb_eq: the two-reader vectors need the secondary taps (TB_EQ_SECONDARY)");
        errors++;
      end else if (!$value$plusargs("vec=%s", vec_dir)) begin
        $display("tb_eq: no +vec=<dir> given");
        errors++;
      end else begin
        run_vectors(LARGE, "two", 1'b1);
      end
    end else begin
      run_one_reader();
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("tb_eq: %0d mismatches", errors);
      $display("TEST FAILED");
      $fatal(1, "tb_eq");
    end
  end

endmodule
