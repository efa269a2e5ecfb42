// Read front end in closed loop

// The five front-end units are wired as in dsg_top, with the zone set driven
// directly and every capture accepted a clock after it is asked for, so that the loops can be compared with
// the model clock for clock without the register block and the back end.
/* verilator lint_off BLKSEQ */

module tb_frontend;
  import dsg_pkg::*;

  localparam dsg_cfg_t CFG = DSG_BUILD;
  localparam int unsigned LANES = CFG.lanes;
  localparam string BUILD = (LANES == 8) ? "large" : "small";
  localparam int LEAD_CLOCKS = 16;
  localparam int ZONE_ID = 3;
  localparam int LOOP_FIELDS = 16;

  logic clk;
  logic rst_n;

  // Front end
  logic adc_valid;
  logic [LANES-1:0][ADC_W-1:0] adc_sample;
  logic [PHASE_W-1:0] fe_phase;
  logic [GAIN_W-1:0] fe_gain;
  logic [POLE_W-1:0] fe_pole;
  logic fe_start;
  logic fe_playing;
  int fe_word;
  int phase_offset;

  // Gates and set
  logic read_gate;
  logic read_gate_sync;
  logic write_gate_sync;
  logic eq_read_gate;
  dsg_set_t active_set;
  logic set_load;

  // Unit connections, named as in dsg_top
  dsg_loop_ctl_t loop_ctl;
  logic ta_active;
  logic ta_erase;
  logic dfe_valid;
  logic [LANES-1:0][SMP_W-1:0] dfe_sample;
  logic [LANES-1:0] dfe_erasure;
  logic eq_valid;
  logic [LANES-1:0][EQ_W-1:0] eq_sample;
  logic [LANES-1:0][EQ_W-1:0] eq_level;
  logic [LANES-1:0][ERR_W-1:0] eq_err;
  logic [LANES-1:0] eq_erasure;
  logic [LANES-1:0] ref_valid;
  logic [LANES-1:0][EQ_W-1:0] ref_level;
  logic ref_preamble;
  dsg_corr_t corr;
  dsg_cap_req_t cap_req;
  dsg_cap_rsp_t cap_rsp;
  logic [LANES-1:0][EQ_W:0] cap_sample;
  logic read_idle;

  // Scenario
  string vec;
  int wave_words;
  int clocks;
  int gate_rise;
  int gate_fall;
  int check_records;
  int preamble_clock;
  int errors;
  int beats_seen;
  int loop_fd;
  int cycle;
  longint watchdog;
  int debug_from;
  int debug_to;
  int acq_limit_bits;

  dsg_gate_sync #(
      .WIDTH(2)
  ) u_gate_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({read_gate, 1'b0}),
      .q    ({read_gate_sync, write_gate_sync})
  );

  // Equalizer's read gate, registered after the synchronizer as in the top level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_read_gate <= 1'b1;
    end else begin
      eq_read_gate <= read_gate_sync;
    end
  end

  dsg_dfe #(
      .CFG(CFG)
  ) u_dfe (
      .clk        (clk),
      .rst_n      (rst_n),
      .set        (active_set),
      .set_load   (set_load),
      .loop_ctl   (loop_ctl),
      .srv_hold   (1'b0),
      .fallback   (1'b0),
      .adc_valid  (adc_valid),
      .adc_sample (adc_sample),
      .eq_valid   (eq_valid),
      .eq_err     (eq_err),
      .eq_erasure (eq_erasure),
      .dfe_valid  (dfe_valid),
      .dfe_sample (dfe_sample),
      .dfe_erasure(dfe_erasure),
      .fe_pole    (fe_pole),
      .ta_active  (ta_active),
      .ta_erase   (ta_erase)
  );

  dsg_eq #(
      .CFG(CFG)
  ) u_eq (
      .clk           (clk),
      .rst_n         (rst_n),
      .set           (active_set),
      .set_load      (set_load),
      .loop_ctl      (loop_ctl),
      .ta_active     (ta_active),
      .srv_hold      (1'b0),
      .dfe_valid     (dfe_valid),
      .dfe_sample    (dfe_sample),
      .dfe_erasure   (dfe_erasure),
      .sec_sample    ('0),
      .sec_erasure   ('0),
      .fallback_start(1'b0),
      .fallback      (1'b0),
      .ta_erase      (ta_erase),
      .read_gate     (eq_read_gate),
      .ref_valid     (ref_valid),
      .ref_level     (ref_level),
      .ref_preamble  (ref_preamble),
      .eq_valid      (eq_valid),
      .eq_sample     (eq_sample),
      .eq_level      (eq_level),
      .eq_err        (eq_err),
      .eq_erasure    (eq_erasure)
  );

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
      .set       (active_set),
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
      .set       (active_set),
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

  dsg_acq #(
      .CFG(CFG)
  ) u_acq (
      .clk         (clk),
      .rst_n       (rst_n),
      .set         (active_set),
      .read_gate   (read_gate_sync),
      .write_gate  (write_gate_sync),
      .zone_busy   (1'b0),
      .srv_hold    (1'b0),
      .corr        (corr),
      .rd_info     ('0),
      .fallback    (1'b0),
      .eq_valid    (eq_valid),
      .eq_sample   (eq_sample),
      .eq_level    (eq_level),
      .eq_err      (eq_err),
      .eq_erasure  (eq_erasure),
      .loop_ctl    (loop_ctl),
      .ref_valid   (ref_valid),
      .ref_level   (ref_level),
      .ref_preamble(ref_preamble),
      .cap_req     (cap_req),
      .cap_sample  (cap_sample),
      .cap_rsp     (cap_rsp),
      .idle        (read_idle)
  );

  // Accept every capture in the clock after it is asked for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_rsp <= '0;
    end else begin
      cap_rsp          <= '0;
      cap_rsp.accept   <= cap_req.open;
      cap_rsp.alloc_ok <= cap_req.open;
    end
  end

  dsg_fe_model #(
      .LANES(LANES)
  ) u_fe (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (fe_start),
      .phase_offset(phase_offset),
      .fe_phase    (fe_phase),
      .fe_gain     (fe_gain),
      .fe_pole     (fe_pole),
      .adc_valid   (adc_valid),
      .adc_sample  (adc_sample),
      .playing     (fe_playing),
      .word        (fe_word)
  );

  `define DSG_TB_CHANNEL_ONLY
  `include "dsg_tb_host.svh"
  `undef DSG_TB_CHANNEL_ONLY

  // Watchdog
  always @(posedge clk) begin
    watchdog++;
    if (watchdog > 64'd400000) fail("watchdog");
  end

  // Read the zone set the model used
  task automatic read_zone(input string path);
    int fd;
    string name;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    active_set = '0;
    active_set.valid = 1'b1;
    active_set.zone_id = ZONE_IDX_W'(ZONE_ID);
    active_set.epoch = 1;
    while ($fscanf(
        fd, "%s %d", name, value
    ) == 2) begin
      case (name)
        "g0": active_set.zone.target_g0 = value[TGT_W-1:0];
        "g1": active_set.zone.target_g1 = value[TGT_W-1:0];
        "g2": active_set.zone.target_g2 = value[TGT_W-1:0];
        "preamble_len": active_set.zone.preamble_len = value[9:0];
        "gap_len": active_set.zone.gap_len = value[10:0];
        "sync_tol": active_set.zone.sync_tol = value[3:0];
        "sync_margin": active_set.zone.sync_margin = value[3:0];
        "lock_timeout": active_set.zone.lock_timeout = value[9:0];
        "sync_window": active_set.zone.sync_window = value[5:0];
        "iter_local": active_set.zone.iter_local = value[ITER_W-1:0];
        "iter_global": active_set.zone.iter_global = value[ITER_W-1:0];
        "ldpc_offset": active_set.zone.ldpc_offset = value[2:0];
        "eq_mu_acq": active_set.zone.eq_mu_acq = value[SHIFT_W-1:0];
        "eq_mu_trk": active_set.zone.eq_mu_trk = value[SHIFT_W-1:0];
        "eq_leak": active_set.zone.eq_leak = value[SHIFT_W-1:0];
        "eq_gear": active_set.zone.eq_gear = value[GEAR_W-1:0];
        "eq_err_thresh": active_set.zone.eq_err_thresh = value[7:0];
        "eq_err_limit": active_set.zone.eq_err_limit = value[7:0];
        "gain_init": active_set.zone.gain_init = value[GAIN_W-1:0];
        "agc_acq": active_set.zone.agc_acq = value[SHIFT_W-1:0];
        "agc_trk": active_set.zone.agc_trk = value[SHIFT_W-1:0];
        "agc_gear": active_set.zone.agc_gear = value[GEAR_W-1:0];
        "tim_kp_acq": active_set.zone.tim_kp_acq = value[SHIFT_W-1:0];
        "tim_kp_trk": active_set.zone.tim_kp_trk = value[SHIFT_W-1:0];
        "tim_ki_acq": active_set.zone.tim_ki_acq = value[SHIFT_W-1:0];
        "tim_ki_trk": active_set.zone.tim_ki_trk = value[SHIFT_W-1:0];
        "tim_gear": active_set.zone.tim_gear = value[GEAR_W-1:0];
        "tim_freq": active_set.zone.tim_freq = value[FREQ_W-1:0];
        "dfe_acq": active_set.zone.dfe_acq = value[SHIFT_W-1:0];
        "dfe_trk": active_set.zone.dfe_trk = value[SHIFT_W-1:0];
        "asym_a": active_set.zone.asym_a = value[7:0];
        "ta_level": active_set.zone.ta_level = value[7:0];
        "ta_clip_count": active_set.zone.ta_clip_count = value[7:0];
        "ta_release": active_set.zone.ta_release = value[7:0];
        "ta_hold": active_set.zone.ta_hold = value[5:0];
        "pole_code": active_set.zone.pole_code = value[POLE_W-1:0];
        "pole_ta": active_set.zone.pole_ta = value[POLE_W-1:0];
        "ta_retrip": active_set.zone.ta_retrip = value[1:0];
        "ta_gap_step": active_set.zone.ta_gap_step = value[1:0];
        "tone_window": active_set.zone.tone_window = value[7:0];
        "tone_miss": active_set.zone.tone_miss = value[5:0];
        "tone_hyst": active_set.zone.tone_hyst = value[4:0];
        "sm1": active_set.glb.sm1 = value;
        "sm2": active_set.glb.sm2 = value;
        "sm_len": active_set.glb.sm_len = value[5:0];
        "eq_freeze": active_set.glb.eq_freeze = value[0];
        "loop_freeze": active_set.glb.loop_freeze = value[0];
        "ta_enable": active_set.glb.ta_enable = value[0];
        default: begin
          for (int i = 0; i < MAX_TAPS; i++) begin
            if (name == $sformatf("tap_init%0d", i)) begin
              active_set.zone.tap_init[i] = value[TAP_W-1:0];
            end
          end
          for (int i = 0; i < 8; i++) begin
            if (name == $sformatf("det_level%0d", i)) begin
              active_set.zone.det_level[i] = value[EQ_W-1:0];
            end
            if (name == $sformatf("precomp%0d", i)) begin
              active_set.zone.precomp[i] = value[PRECOMP_W-1:0];
            end
          end
        end
      endcase
    end
    $fclose(fd);
  endtask

  // Print the DFE and equalizer lanes of one clock
  task automatic show_lanes(input int t);
    string line;
    line = $sformatf("tb_frontend: clock %0d dfe", t);
    for (int l = 0; l < LANES; l++) line = {line, $sformatf(" %0d", $signed(dfe_sample[l]))};
    line = {line, " eq"};
    for (int l = 0; l < LANES; l++) line = {line, $sformatf(" %0d", $signed(eq_sample[l]))};
    line = {line, " err"};
    for (int l = 0; l < LANES; l++) line = {line, $sformatf(" %0d", $signed(eq_err[l]))};
    line = {line, " ref"};
    for (int l = 0; l < LANES; l++) line = {line, $sformatf(" %0d", u_eq.known[l])};
    line = {
      line,
      $sformatf(
          " ctl %0d %0d %0d %0d %0d %0d %0d",
          loop_ctl.gate,
          loop_ctl.start,
          loop_ctl.locked,
          loop_ctl.data_field,
          loop_ctl.hold,
          loop_ctl.restore,
          loop_ctl.tap_hold
      )
    };
    $display("%s", line);
  endtask

  // Name a field of the loop file
  function automatic string field_name(input int i);
    string names[LOOP_FIELDS] = '{
        "fe_phase",
        "fe_gain",
        "fe_pole",
        "open",
        "beat",
        "first",
        "last",
        "close",
        "reason",
        "sm2_framed",
        "locked",
        "gate",
        "start",
        "data_field",
        "restore",
        "ref_valid"
    };
    return (i < LOOP_FIELDS) ? names[i] : $sformatf("lane %0d", i - LOOP_FIELDS);
  endfunction

  // Compare one clock against the loop model
  task automatic compare_clock(input int t);
    int count;
    int expected[LOOP_FIELDS+LANES];
    int got[LOOP_FIELDS+LANES];
    int bad;
    count = 0;
    for (int i = 0; i < LOOP_FIELDS + LANES; i++) count += $fscanf(loop_fd, "%d", expected[i]);
    if (count != LOOP_FIELDS + LANES) fail($sformatf("loop file ends at clock %0d", t));
    got[0]  = int'(fe_phase);
    got[1]  = int'(fe_gain);
    got[2]  = int'(fe_pole);
    got[3]  = int'(cap_req.open);
    got[4]  = int'(cap_req.beat);
    got[5]  = int'(cap_req.first);
    got[6]  = int'(cap_req.last);
    got[7]  = int'(cap_req.close);
    got[8]  = cap_req.close ? int'(cap_req.reason) : expected[8];
    got[9]  = cap_req.first ? int'(cap_req.sm2_framed) : expected[9];
    got[10] = int'(loop_ctl.locked);
    got[11] = int'(loop_ctl.gate);
    got[12] = int'(loop_ctl.start);
    got[13] = int'(loop_ctl.data_field);
    got[14] = int'(loop_ctl.restore);
    got[15] = int'(u_eq.known);
    for (int l = 0; l < LANES; l++)
      got[LOOP_FIELDS+l] = cap_req.beat ? int'(cap_sample[l]) : expected[LOOP_FIELDS+l];
    bad = 0;
    for (int i = 0; i < LOOP_FIELDS + LANES; i++) if (got[i] != expected[i]) bad = 1;
    if (cap_req.beat) beats_seen++;
    if (bad != 0) begin
      errors++;
      if (errors <= 10) begin
        $display("tb_frontend: mismatch at clock %0d (got/expected)", t);
        for (int i = 0; i < LOOP_FIELDS + LANES; i++) begin
          if (got[i] != expected[i])
            $display("tb_frontend:   %s: %0d/%0d", field_name(i), got[i], expected[i]);
        end
      end
    end
  endtask

  // Run one scenario from reset
  task automatic run_scenario(input string dir, input int index);
    int fd;
    int drain_clocks;
    int lock_clock;
    int first_clock;
    int first_sm2;
    int errors_before;
    errors_before = errors;
    beats_seen = 0;
    watchdog = 0;

    // Read the scenario
    fd = $fopen({dir, "/meta_", BUILD, ".txt"}, "r");
    if (fd == 0) fail({"cannot open the meta file in ", dir});
    if ($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d",
            wave_words,
            phase_offset,
            clocks,
            gate_rise,
            gate_fall,
            drain_clocks,
            check_records,
            preamble_clock
        ) != 8)
      fail("bad meta file");
    $fclose(fd);
    read_zone({dir, "/zone_", BUILD, ".txt"});
    u_fe.load({dir, "/wave_", BUILD, ".hex"}, wave_words);
    loop_fd = $fopen({dir, "/loop_", BUILD, ".txt"}, "r");
    if (loop_fd == 0) fail({"cannot open the loop file in ", dir});
    $display(
        "tb_frontend: scenario %0d, %s build, %0d clocks, gate %0d to %0d (drain limit %0d unused here)",
        index, BUILD, clocks, gate_rise, gate_fall, drain_clocks);

    // Reset, then load the set LEAD_CLOCKS before clock 0
    rst_n = 1'b0;
    read_gate = 1'b0;
    fe_start = 1'b0;
    set_load = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    for (int t = -LEAD_CLOCKS; t < 0; t++) begin
      set_load = (t == -LEAD_CLOCKS);
      @(negedge clk);
    end
    set_load = 1'b0;

    // Start the front end in clock 0, then drive the gate and compare each clock
    lock_clock = -1;
    first_clock = -1;
    first_sm2 = 0;
    for (cycle = 0; cycle < clocks; cycle++) begin
      fe_start  = (cycle == 0);
      read_gate = (gate_rise <= cycle) && (cycle < gate_fall);
      compare_clock(cycle);
      if (lock_clock < 0 && loop_ctl.locked) lock_clock = cycle;
      if (first_clock < 0 && cap_req.first) begin
        first_clock = cycle;
        first_sm2   = int'(cap_req.sm2_framed);
      end
      if (debug_from <= cycle && cycle < debug_to) show_lanes(cycle);
      if (cycle % 1000 == 0) begin
        $display(
            "tb_frontend: clock %0d, word %0d, fe_phase %0d fe_gain %0d, %0d beats, %0d mismatches",
            cycle, fe_word, fe_phase, fe_gain, beats_seen, errors);
      end
      @(negedge clk);
    end
    $fclose(loop_fd);

    // The sequencer is idle and the front end still playing after the gate falls
    if (!read_idle || !fe_playing) begin
      $display("tb_frontend: scenario %0d ends with idle %0b and the front end playing %0b", index,
               read_idle, fe_playing);
      errors++;
    end
    $display("tb_frontend: scenario %0d: compared %0d clocks, %0d beats, %0d mismatches", index,
             clocks, beats_seen, errors - errors_before);

    // Report acquisition from the preamble's first clock at the port
    if (lock_clock < 0) begin
      $display("tb_frontend: scenario %0d: ACQ no lock", index);
    end else begin
      $display("tb_frontend: scenario %0d: ACQ lock_bits %0d first_beat_clock %0d sm2_framed %0d",
               index, (lock_clock - preamble_clock) * LANES, first_clock, first_sm2);
    end
    if (acq_limit_bits > 0) begin
      if (lock_clock < 0 || (lock_clock - preamble_clock) * LANES > acq_limit_bits ||
          first_clock < 0 || first_sm2 != 0) begin
        $display("tb_frontend: scenario %0d misses the acquisition target", index);
        errors++;
      end
    end else if (check_records != 0 && beats_seen != (CODE_BITS + POST_BITS) / LANES) begin
      $display("tb_frontend: scenario %0d captured %0d beats", index, beats_seen);
      errors++;
    end
  endtask

  initial begin
    int fd;
    int count;
    int index;
    string dir;
    errors = 0;
    watchdog = 0;
    rst_n = 1'b0;
    read_gate = 1'b0;
    fe_start = 1'b0;
    set_load = 1'b0;
    active_set = '0;
    if (!$value$plusargs("vec=%s", vec)) fail("no +vec=<dir>");
    if (!$value$plusargs("debug_from=%d", debug_from)) debug_from = 0;
    if (!$value$plusargs("debug_to=%d", debug_to)) debug_to = 0;
    if (!$value$plusargs("acq_limit_bits=%d", acq_limit_bits)) acq_limit_bits = 0;

    // Run every scenario of the list
    fd = $fopen({vec, "/scenarios_", BUILD, ".txt"}, "r");
    if (fd == 0) fail({"cannot open ", vec, "/scenarios_", BUILD, ".txt"});
    index = 0;
    forever begin
      count = $fscanf(fd, "%s", dir);
      if (count != 1) break;
      run_scenario({vec, "/", dir}, index);
      index++;
    end
    $fclose(fd);
    if (index == 0) fail("no scenario listed");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors over %0d scenarios", errors, index);
      $error("tb_frontend failed");
    end
    $finish;
  end

endmodule

/* verilator lint_on BLKSEQ */
