// Sequencer and sync-search bench for one build

module dsg_acq_bench
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t    CFG  = DSG_LARGE,
    parameter string       NAME = "large",
    parameter int unsigned SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int L = CFG.lanes;
  localparam int BEATS = SLOT_BITS / L;
  localparam int STREAM_MAX = 40000;
  localparam int NEVER = 32'h7fff_ffff;
  localparam int SETTLE = 10;
  localparam int SECTOR_LIMIT = 20000;
  localparam int TONE_HOLD = 32 / L / 2 + 1;
  localparam int MARGIN = 3;
  localparam int DAMAGE = 8;
  localparam int BEAT_LAG = 7;
  localparam int GATE_REG = 1;
  localparam int SYNC_LATENCY = 3 * L + (CFG.taps - 1) / 2 - 1;
  localparam int STREAM_LAG = GATE_REG * L + SYNC_LATENCY;
  localparam int WINDOW = 8;

  typedef enum int {
    EXPECT_SM1,
    EXPECT_SM2,
    EXPECT_CLOSE,
    EXPECT_NOTHING
  } outcome_e;

  // Device under test
  logic                             rst_n;
  dsg_set_t                         set;
  logic                             read_gate;
  logic                             write_gate;
  logic                             zone_busy;
  dsg_corr_t                        corr;
  logic                             eq_valid;
  logic          [L-1:0][ EQ_W-1:0] eq_sample;
  logic          [L-1:0][ EQ_W-1:0] eq_level;
  logic          [L-1:0][ERR_W-1:0] eq_err;
  logic          [L-1:0]            eq_erasure;
  dsg_loop_ctl_t                    loop_ctl;
  logic          [L-1:0]            ref_valid;
  logic          [L-1:0][ EQ_W-1:0] ref_level;
  logic                             ref_preamble;
  dsg_cap_req_t                     cap_req;
  logic          [L-1:0][   EQ_W:0] cap_sample;
  dsg_cap_rsp_t                     cap_rsp;
  logic                             idle;

  dsg_acq #(
      .CFG(CFG)
  ) u_acq (
      .clk         (clk),
      .rst_n       (rst_n),
      .set         (set),
      .read_gate   (read_gate),
      .write_gate  (write_gate),
      .zone_busy   (zone_busy),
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
      .idle        (idle)
  );

  // Stream built by the scenario
  bit                  stream_bit      [STREAM_MAX];
  logic     [EQ_W-1:0] stream_true     [STREAM_MAX];
  logic     [EQ_W-1:0] stream_level    [STREAM_MAX];
  logic     [EQ_W-1:0] stream_sample   [STREAM_MAX];
  bit                  stream_era      [STREAM_MAX];
  bit                  stream_known    [STREAM_MAX];
  int                  stream_len;
  int                  preamble_first;
  int                  preamble_last;
  int                  sm1_last;
  int                  gap_first;
  int                  sm2_last;
  int                  data_first;

  // Scenario controls
  int                  cyc = 0;
  int                  gate_on;
  int                  gate_off;
  int                  tone_from;
  int                  tone_lag;
  int                  reset_at;
  int                  reset_len;
  bit                  refuse_mode;
  bit                  write_gate_mode;
  int                  rng;
  bit                  want_restore;

  // Sector observations
  int                  seen_open;
  int                  seen_close;
  dsg_end_e            seen_reason;
  int                  seen_first;
  int                  seen_last;
  int                  seen_beats;
  bit                  seen_sm2;
  int                  seen_start;
  int                  seen_lock;
  int                  seen_restore;
  int                  seen_tap_hold;
  int                  beat_errors;
  int                  ref_errors;
  int                  ref_checked;
  int                  expected_data;

  // Vector case from the model, and what the unit did with it
  localparam int VEC_CLOCKS_MAX = 8192;
  localparam int VEC_TAIL = 8;
  bit                     vec_mode;
  int                     vec_clock0;
  int                     vec_clocks;
  bit                     vec_gate        [VEC_CLOCKS_MAX];
  bit                     vec_tone        [VEC_CLOCKS_MAX];
  logic [L-1:0][EQ_W-1:0] vec_sample      [VEC_CLOCKS_MAX];
  logic [L-1:0][EQ_W-1:0] vec_level       [VEC_CLOCKS_MAX];
  logic [L-1:0]           vec_erasure     [VEC_CLOCKS_MAX];
  int                     vec_start;
  int                     vec_gap;
  int                     vec_len;
  int                     got_lock;
  int                     got_found;
  int                     got_mark;
  int                     got_s1;
  int                     got_s2;
  int                     got_first;
  bit                     got_sm2;
  int                     got_beats;
  int                     got_beat_errors;
  int                     got_close;
  int                     got_reason;
  int                     got_tap_hold;

  // Zone target in use, for the independent level model
  int                     g0;
  int                     g1;
  int                     g2;

  function automatic int nrz(bit b);
    return b ? 1 : -1;
  endfunction

  function automatic logic [EQ_W-1:0] model_level(bit newest, bit middle, bit oldest);
    return EQ_W'(g0 * nrz(newest) + g1 * nrz(middle) + g2 * nrz(oldest));
  endfunction

  function automatic int next_random();
    rng = rng * 1103515245 + 12345;
    return (rng >>> 8) & 32'h00ff_ffff;
  endfunction

  // Clock counter and drivers
  always @(posedge clk) begin
    int c;
    c = cyc + 1;
    cyc <= c;
    rst_n <= !(c >= reset_at && c < reset_at + reset_len);
    read_gate <= (c >= gate_on) && (c < gate_off);
    write_gate <= write_gate_mode && (c >= gate_on - 3) && (c < gate_off);
    corr.valid <= 1'b1;
    corr.tone <= (c >= tone_from) && (c < gate_off);
    corr.whole <= (c >= tone_from) && (c < gate_off);
    corr.in_phase <= 16'(c);
    corr.quadrature <= 16'(-c);
    eq_valid <= 1'b1;
    for (int l = 0; l < L; l++) begin
      int index;
      index = (c - gate_on) * L + l - STREAM_LAG;
      if (gate_on != NEVER && index >= 0 && index < stream_len) begin
        eq_level[l]   <= stream_level[index];
        eq_sample[l]  <= stream_sample[index];
        eq_erasure[l] <= stream_era[index];
      end else begin
        eq_level[l]   <= '0;
        eq_sample[l]  <= EQ_W'(c + l);
        eq_erasure[l] <= 1'b0;
      end
      eq_err[l] <= ERR_W'((c + l) % 3 - 1);
    end

    // Vector cases drive every input from the file
    if (vec_mode) begin
      int t;
      t = c - vec_clock0;
      write_gate <= 1'b0;
      corr.in_phase <= '0;
      corr.quadrature <= '0;
      if (t >= 0 && t < vec_clocks) begin
        read_gate  <= vec_gate[t];
        corr.valid <= vec_tone[t];
        corr.tone  <= vec_tone[t];
        corr.whole <= vec_tone[t];
        eq_sample  <= vec_sample[t];
        eq_level   <= vec_level[t];
        eq_erasure <= vec_erasure[t];
        for (int l = 0; l < L; l++) begin
          eq_err[l] <= ERR_W'(int'($signed(vec_sample[t][l])) - int'($signed(vec_level[t][l])));
        end
      end else begin
        read_gate  <= 1'b0;
        corr.valid <= 1'b0;
        corr.tone  <= 1'b0;
        corr.whole <= 1'b0;
        eq_sample  <= '0;
        eq_level   <= '0;
        eq_err     <= '0;
        eq_erasure <= '0;
      end
    end
  end

  // Buffer responder
  always @(posedge clk) begin
    cap_rsp.accept     <= cap_req.open && !refuse_mode;
    cap_rsp.refuse     <= cap_req.open && refuse_mode;
    cap_rsp.alloc_ok   <= cap_req.first;
    cap_rsp.alloc_fail <= 1'b0;
  end

  // Output monitor
  always @(negedge clk) begin
    int misses;
    if (rst_n) begin
      if (cap_req.open) seen_open = cyc;
      if (cap_req.close) begin
        seen_close  = cyc;
        seen_reason = cap_req.reason;
      end
      if (loop_ctl.start) seen_start = cyc;
      if (loop_ctl.locked && seen_lock == NEVER) seen_lock = cyc;
      if (loop_ctl.restore) seen_restore = cyc;
      if (loop_ctl.tap_hold && seen_tap_hold == NEVER) seen_tap_hold = cyc;
      if (cap_req.beat) begin
        if (cap_req.first) begin
          seen_first = cyc;
          seen_sm2   = cap_req.sm2_framed;
          seen_beats = 0;
        end
        for (int l = 0; l < L; l++) begin
          int index;
          index = expected_data + seen_beats * L + l;
          if (index < 0 || index >= stream_len
              || cap_sample[l] !== {stream_era[index], stream_sample[index]}) begin
            beat_errors++;
          end
        end
        seen_beats++;
        if (cap_req.last) seen_last = cyc;
      end

      // Known levels must match the stream wherever the equalizer would take them
      // for the next eq output: the preamble's only while this output matches it
      misses = 0;
      for (int l = 0; l < L; l++) begin
        if (eq_level[l] != ref_level[l]) misses++;
      end
      for (int l = 0; l < L; l++) begin
        int index;
        index = (cyc + 1 - gate_on) * L + l - STREAM_LAG;
        if (read_gate && (ref_valid[l] || (ref_preamble && eq_valid && misses <= 1))
            && index >= 0 && index < stream_len) begin
          if (stream_known[index]) begin
            ref_checked++;
            if (ref_level[l] != stream_true[index]) ref_errors++;
          end
        end
      end
    end
  end

  // Monitor of a vector case, clocks counted from its clock 0
  always @(negedge clk) begin
    if (vec_mode && rst_n) begin
      int t;
      t = cyc - vec_clock0;
      if (loop_ctl.locked && got_lock < 0) got_lock = t;
      if (loop_ctl.tap_hold && got_tap_hold < 0) got_tap_hold = t;
      if (u_acq.sync_take && got_found < 0) begin
        got_found = t;
        got_mark  = u_acq.found_sm2 ? 2 : 1;
        if (u_acq.found_sm2) begin
          got_s2 = (t - 5) * L + int'(u_acq.found_pos);
        end else begin
          got_s1 = (t - 5) * L + int'(u_acq.found_pos);
        end
      end
      if (u_acq.u_sync.window_done && u_acq.u_sync.track && u_acq.u_sync.window_found) begin
        got_s2 = got_s1 + vec_gap + vec_len - 2 + int'(u_acq.u_sync.window_shift);
      end
      if (cap_req.close && got_close < 0) begin
        got_close  = t;
        got_reason = int'(cap_req.reason);
      end
      if (cap_req.beat) begin
        if (cap_req.first) begin
          got_first = t;
          got_sm2   = cap_req.sm2_framed;
          got_beats = 0;
        end
        for (int l = 0; l < L; l++) begin
          int index;
          index = vec_start + got_beats * L + l;
          if (vec_start < 0) begin
            got_beat_errors++;
          end else if (index < vec_clocks * L) begin
            if (cap_sample[l] !== {vec_erasure[index/L][index%L], vec_sample[index/L][index%L]})
              got_beat_errors++;
          end
        end
        got_beats++;
      end
    end
  end

  // Compare one expected value of a vector case
  task automatic check_value(input string label, input string what, input int got, input int want);
    if (got != want) begin
      errors++;
      $display("%s: FAIL %s: %s %0d, expected %0d", NAME, label, what, got, want);
    end
  endtask

  // Run one vector case and judge it against the model
  task automatic run_vector_case(input string label, input int want_mark, input int want_lock,
                                 input int want_found, input int want_s1, input int want_s2,
                                 input int want_sm2, input int want_close, input int want_reason,
                                 input int want_tap_hold);
    int lane_shift;
    lane_shift      = $clog2(L);
    got_lock        = -1;
    got_found       = -1;
    got_mark        = 0;
    got_s1          = -1;
    got_s2          = -1;
    got_first       = -1;
    got_sm2         = 1'b0;
    got_beats       = 0;
    got_beat_errors = 0;
    got_close       = -1;
    got_reason      = 0;
    got_tap_hold    = -1;

    // Reset with the set loaded, then play the stimulus and a tail with the gate low
    gate_on         = NEVER;
    vec_clock0      = NEVER;
    vec_mode        = 1'b1;
    reset_at        = cyc + 2;
    reset_len       = 3;
    wait_clocks(10);
    vec_clock0 = cyc + 2;
    wait_clocks(vec_clocks + VEC_TAIL + 4);

    // Judge
    check_value(label, "mark", got_mark, want_mark);
    check_value(label, "lock clock", got_lock, want_lock);
    check_value(label, "found clock", got_found, want_found);
    check_value(label, "SM1 end", got_s1, want_s1);
    check_value(label, "SM2 end", got_s2, want_s2);
    check_value(label, "first beat clock", got_first,
                (vec_start < 0) ? -1 : (vec_start >>> lane_shift) + BEAT_LAG);
    check_value(label, "sm2_framed", int'(got_sm2), want_sm2);
    check_value(label, "close clock", got_close, want_close);
    check_value(label, "close reason", got_reason, want_reason);
    check_value(label, "tap hold clock", got_tap_hold, want_tap_hold);
    check_value(label, "beat sample errors", got_beat_errors, 0);
    $display("%s: vector %s done (lock %0d, found %0d, mark %0d, first %0d, %0d beats, close %0d)",
             NAME, label, got_lock, got_found, got_mark, got_first, got_beats, got_close);
    vec_mode = 1'b0;
    wait_clocks(3);
  endtask

  // Read the model's cases and run them
  task automatic run_vectors();
    string dir;
    string path;
    string word;
    string label;
    int fd;
    int cases;
    int zone_values[10];
    logic [31:0] sm1;
    logic [31:0] sm2;
    int sm_len;
    int want[10];
    if (!$value$plusargs("vec=%s", dir)) begin
      check(1'b0, "no +vec=<dir> for the vector cases");
      return;
    end
    path = {dir, "/sync_", NAME, ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      check(1'b0, {"cannot open ", path});
      return;
    end
    cases = 0;
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      int count;
      if (word != "case" || $fscanf(fd, "%s %d", label, vec_clocks) != 2) begin
        check(1'b0, {"bad case line in ", path});
        break;
      end
      if (vec_clocks <= 0 || vec_clocks > VEC_CLOCKS_MAX) begin
        check(1'b0, $sformatf("%s: %0d clocks out of range", label, vec_clocks));
        break;
      end

      // Zone, marks and expected results
      count = $fscanf(fd, "%s", word);
      for (int f = 0; f < 10; f++) count += $fscanf(fd, "%d", zone_values[f]);
      if (count != 11 || word != "zone") begin
        check(1'b0, {label, ": bad zone line"});
        break;
      end
      count = $fscanf(fd, "%s %h %h %d", word, sm1, sm2, sm_len);
      if (count != 4 || word != "marks") begin
        check(1'b0, {label, ": bad marks line"});
        break;
      end
      count = $fscanf(fd, "%s", word);
      for (int f = 0; f < 10; f++) count += $fscanf(fd, "%d", want[f]);
      if (count != 11 || word != "expect") begin
        check(1'b0, {label, ": bad expect line"});
        break;
      end

      // Stimulus lines
      for (int t = 0; t < vec_clocks; t++) begin
        int gate;
        int tone;
        logic [L*EQ_W-1:0] sample_bits;
        logic [L*EQ_W-1:0] level_bits;
        logic [L-1:0] erasure_bits;
        if ($fscanf(
                fd, "%d %d %h %h %h", gate, tone, sample_bits, level_bits, erasure_bits
            ) != 5) begin
          check(1'b0, $sformatf("%s: bad stimulus line %0d", label, t));
          vec_clocks = t;
          break;
        end
        vec_gate[t] = gate != 0;
        vec_tone[t] = tone != 0;
        vec_sample[t] = sample_bits;
        vec_level[t] = level_bits;
        vec_erasure[t] = erasure_bits;
      end

      // Set of the case
      set = '0;
      set.valid = 1'b1;
      set.zone.target_g0 = TGT_W'(zone_values[0]);
      set.zone.target_g1 = TGT_W'(zone_values[1]);
      set.zone.target_g2 = TGT_W'(zone_values[2]);
      set.zone.preamble_len = 10'(zone_values[3]);
      set.zone.gap_len = 11'(zone_values[4]);
      set.zone.sync_tol = 4'(zone_values[5]);
      set.zone.sync_margin = 4'(zone_values[6]);
      set.zone.lock_timeout = 10'(zone_values[7]);
      set.zone.sync_window = 6'(zone_values[8]);
      set.zone.eq_err_thresh = 8'(zone_values[9]);
      set.glb.sm1 = sm1;
      set.glb.sm2 = sm2;
      set.glb.sm_len = 6'(sm_len);
      vec_gap = zone_values[4];
      vec_len = sm_len;
      vec_start = want[5];
      run_vector_case(label, want[0], want[1], want[2], want[3], want[4], want[6], want[7], want[8],
                      want[9]);
      cases++;
    end
    $fclose(fd);
    check(cases > 0, {"no vector cases in ", path});
    $display("%s: %0d vector cases", NAME, cases);
  endtask

  // Build one sector stream
  task automatic build_stream(input int lead, input int preamble_len, input int gap_len,
                              input int sm_len, input logic [31:0] sm1, input logic [31:0] sm2);
    int k;
    logic [6:0] prbs;
    k = 0;
    for (int i = 0; i < lead; i++) begin
      stream_bit[k]   = next_random() % 2 == 1;
      stream_known[k] = 1'b0;
      k++;
    end
    preamble_first = k;
    for (int i = 0; i < preamble_len; i++) begin
      stream_bit[k]   = (i % 4) < 2;
      stream_known[k] = 1'b1;
      k++;
    end
    preamble_last = k - 1;
    for (int i = sm_len - 1; i >= 0; i--) begin
      stream_bit[k]   = sm1[i];
      stream_known[k] = 1'b0;
      k++;
    end
    sm1_last = k - 1;
    gap_first = k;
    prbs = 7'h7f;
    for (int i = 0; i < gap_len; i++) begin
      bit out;
      out = prbs[6] ^ prbs[5];
      prbs = {prbs[5:0], out};
      stream_bit[k] = out;
      stream_known[k] = 1'b1;
      k++;
    end
    for (int i = sm_len - 1; i >= 0; i--) begin
      stream_bit[k]   = sm2[i];
      stream_known[k] = 1'b1;
      k++;
    end
    sm2_last   = k - 1;
    data_first = k;
    for (int i = 0; i < SLOT_BITS + 64; i++) begin
      stream_bit[k]   = (next_random() / 128) % 2 == 1;
      stream_known[k] = 1'b0;
      k++;
    end
    stream_len = k;
    for (int i = 0; i < stream_len; i++) begin
      bit b1;
      bit b2;
      b1 = (i >= 1) ? stream_bit[i-1] : 1'b0;
      b2 = (i >= 2) ? stream_bit[i-2] : 1'b0;
      stream_true[i]   = model_level(stream_bit[i], b1, b2);
      stream_level[i]  = stream_true[i];
      stream_sample[i] = stream_true[i] + EQ_W'(next_random() % (2 * MARGIN + 1) - MARGIN);
      stream_era[i]    = (next_random() % 16) == 0;
    end

    // Keep both marks unmarked, because the search counts every marked sample as an error
    for (int i = preamble_last + 1; i <= sm1_last; i++) stream_era[i] = 1'b0;
    for (int i = sm2_last - sm_len + 1; i <= sm2_last; i++) stream_era[i] = 1'b0;
  endtask

  // Move n samples of a mark beyond the margin, spread over it
  task automatic damage_mark(input int last, input int sm_len, input int count);
    for (int e = 0; e < count; e++) begin
      int index;
      index = last - (e * 5 + 1) % sm_len;
      stream_sample[index] = stream_true[index] + EQ_W'(DAMAGE);
    end
  endtask

  // Mark n samples of a mark as erasures at their own values, spread over it
  task automatic erase_mark(input int last, input int sm_len, input int count);
    for (int e = 0; e < count; e++) begin
      stream_era[last-(e*5+1)%sm_len] = 1'b1;
    end
  endtask

  // Write a copy of a mark into the stream, which then holds no known levels there
  task automatic copy_mark(input int first, input int sm_len, input logic [31:0] mark);
    for (int i = 0; i < sm_len; i++) begin
      stream_bit[first+i] = mark[sm_len-1-i];
    end
    for (int i = first; i < first + sm_len + 2; i++) begin
      stream_true[i]   = model_level(stream_bit[i], stream_bit[i-1], stream_bit[i-2]);
      stream_level[i]  = stream_true[i];
      stream_sample[i] = stream_true[i];
      stream_known[i]  = 1'b0;
    end
  endtask

  task automatic clear_observations();
    seen_open     = NEVER;
    seen_close    = NEVER;
    seen_reason   = END_OK;
    seen_first    = NEVER;
    seen_last     = NEVER;
    seen_beats    = 0;
    seen_sm2      = 1'b0;
    seen_start    = NEVER;
    seen_lock     = NEVER;
    seen_restore  = NEVER;
    seen_tap_hold = NEVER;
    beat_errors   = 0;
    ref_errors    = 0;
    ref_checked   = 0;
  endtask

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("%s: FAIL %s (clock %0d)", NAME, what, cyc);
    end
  endtask

  // Clocks in which the sequencer learns that SM1's and SM2's windows have closed
  function automatic int sm1_closed_at(input int gate_clock);
    int last;
    last = int'(set.zone.preamble_len) + int'(set.glb.sm_len) - 1 + int'(set.zone.sync_window);
    return gate_clock + (last + SYNC_LATENCY) / L + 5;
  endfunction

  function automatic int sync_closed_at(input int gate_clock);
    int last;
    last = int'(set.zone.preamble_len) + 2 * int'(set.glb.sm_len) - 1 + int'(set.zone.gap_len)
           + int'(set.zone.sync_window);
    return gate_clock + (last + SYNC_LATENCY) / L + 5;
  endfunction

  task automatic load_zone(input int t0, input int t1, input int t2, input int preamble_len,
                           input int gap_len, input int sm_len, input logic [31:0] sm1,
                           input logic [31:0] sm2, input int tol, input int timeout);
    set = '0;
    set.valid = 1'b1;
    set.zone.target_g0 = TGT_W'(t0);
    set.zone.target_g1 = TGT_W'(t1);
    set.zone.target_g2 = TGT_W'(t2);
    set.zone.preamble_len = 10'(preamble_len);
    set.zone.gap_len = 11'(gap_len);
    set.zone.sync_tol = 4'(tol);
    set.zone.sync_margin = 4'(MARGIN);
    set.zone.lock_timeout = 10'(timeout);
    set.zone.sync_window = 6'(WINDOW);
    set.zone.eq_err_thresh = 8'd4;
    set.glb.sm1 = sm1;
    set.glb.sm2 = sm2;
    set.glb.sm_len = 6'(sm_len);
    g0 = t0;
    g1 = t1;
    g2 = t2;
  endtask

  task automatic wait_clocks(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Run one sector and judge it
  task automatic run_sector(input string label, input outcome_e outcome, input int drop_after,
                            input dsg_end_e reason, input int close_at);
    int start_clock;
    int take_clock;
    int mark_last;
    int extra;
    int mark_clock;
    int offset;
    int q;
    int expected_first;
    int expected_start;
    clear_observations();
    wait_clocks(2);
    start_clock = cyc + 4;
    take_clock = start_clock + GATE_REG;
    gate_on = start_clock;
    gate_off = NEVER;
    if (tone_from != NEVER) tone_from = start_clock + tone_lag;
    expected_start = ((take_clock + 3 > tone_from + TONE_HOLD - 1) ? take_clock + 3
                      : tone_from + TONE_HOLD - 1) + 1;

    // Expected data placement from how the stream was built
    mark_last = (outcome == EXPECT_SM2) ? sm2_last : sm1_last;
    extra = (outcome == EXPECT_SM2) ? 0 : int'(set.zone.gap_len) + int'(set.glb.sm_len);
    mark_clock = take_clock + (mark_last + SYNC_LATENCY) / L;
    offset = (mark_last + SYNC_LATENCY) % L + 1 + extra;
    q = offset / L;
    expected_first = mark_clock + q + BEAT_LAG;
    expected_data = data_first;

    // Drop the gate where the scenario asks
    if (drop_after != NEVER) begin
      if (outcome == EXPECT_SM1 || outcome == EXPECT_SM2) begin
        gate_off = expected_first + drop_after;
      end else begin
        gate_off = start_clock + drop_after;
      end
    end

    // Wait for the end of the sector
    for (int t = 0; t < SECTOR_LIMIT + BEATS; t++) begin
      @(posedge clk);
      if (seen_close != NEVER || seen_last != NEVER) break;
      if (outcome == EXPECT_NOTHING && cyc > start_clock + 40) break;
    end
    wait_clocks(2);
    gate_off = cyc + 1;
    wait_clocks(4);

    // Judge the outcome
    check(seen_open == take_clock + 1, {label, ": open one clock after the gate is taken"});
    case (outcome)
      EXPECT_SM1, EXPECT_SM2: begin
        check(seen_start == expected_start, $sformatf(
              "%s: start at %0d, expected %0d", label, seen_start, expected_start));
        check(seen_lock == expected_start + SETTLE + 2, {label, ": lock"});
        check(seen_first == expected_first, $sformatf(
              "%s: first beat at %0d, expected %0d", label, seen_first, expected_first));
        check(seen_sm2 == (outcome == EXPECT_SM2), {label, ": sm2_framed"});
        check(beat_errors == 0, $sformatf("%s: %0d beat sample errors", label, beat_errors));
        check(ref_errors == 0, $sformatf(
              "%s: %0d known-level errors of %0d", label, ref_errors, ref_checked));
        check(seen_restore == NEVER, {label, ": no restore after a mark"});
        if (drop_after == NEVER) begin
          check(seen_last == expected_first + BEATS - 1, {label, ": last beat"});
          check(seen_beats == BEATS, $sformatf("%s: %0d beats", label, seen_beats));
          check(seen_close == NEVER, {label, ": no close after the last beat"});
        end else begin
          check(
              seen_close == expected_first + drop_after + GATE_REG + 1
                && seen_reason == END_GATE_DROP,
              {label, ": close on gate drop"});
          check(seen_beats == drop_after + GATE_REG + 1, $sformatf(
                "%s: %0d beats before the drop", label, seen_beats));
        end
        if (outcome == EXPECT_SM1) begin
          check(ref_checked > 0, {label, ": gap levels driven"});
          check(seen_tap_hold == NEVER, {label, ": no tap hold after SM1"});
        end else begin
          check(seen_tap_hold == sm1_closed_at(take_clock) + 1, $sformatf(
                "%s: tap hold at %0d, expected %0d",
                label,
                seen_tap_hold,
                sm1_closed_at(
                    take_clock
                ) + 1
                ));
        end
      end
      EXPECT_CLOSE: begin
        check(seen_close != NEVER && seen_reason == reason, $sformatf(
              "%s: close reason %0d, expected %0d", label, seen_reason, reason));
        if (close_at != NEVER) begin
          check(seen_close == close_at, $sformatf(
                "%s: close at %0d, expected %0d", label, seen_close, close_at));
        end
        check(seen_first == NEVER, {label, ": no data"});
        if (want_restore) begin
          check(seen_restore == seen_close, {label, ": restore with close"});
        end else begin
          check(seen_restore == NEVER, {label, ": no restore"});
          if (reason inside {END_NO_ZONE, END_ABORTED}) begin
            check(seen_start == NEVER, {label, ": no start"});
          end
        end
      end
      default: begin
        check(seen_close == NEVER && seen_first == NEVER, {label, ": nothing captured"});
      end
    endcase
    $display("%s: %s done (open %0d, start %0d, lock %0d, first %0d, close %0d)", NAME, label,
             seen_open, seen_start, seen_lock, seen_first, seen_close);
    gate_on   = NEVER;
    tone_from = 0;
    tone_lag  = -10;
    wait_clocks(3);
  endtask

  // Scenarios
  initial begin
    int sm_len;
    logic [31:0] sm1;
    logic [31:0] sm2;
    done            = 1'b0;
    errors          = 0;
    rng             = SEED;
    gate_on         = NEVER;
    gate_off        = NEVER;
    tone_from       = 0;
    tone_lag        = -10;
    reset_at        = 1;
    reset_len       = 3;
    refuse_mode     = 1'b0;
    write_gate_mode = 1'b0;
    want_restore    = 1'b1;
    zone_busy       = 1'b0;
    stream_len      = 0;
    vec_mode        = 1'b0;
    vec_clocks      = 0;
    set             = '0;
    sm1             = 32'h8f3a_b4e1;
    sm2             = 32'h2d71_9c5b;
    clear_observations();
    wait_clocks(10);

    // Every lane offset, both marks, tolerance 0, symmetric target
    sm_len = 16;
    load_zone(8, 16, 8, 200, 64, sm_len, sm1, sm2, 0, 400);
    for (int lead = 0; lead < L; lead++) begin
      build_stream(lead, 200, 64, sm_len, sm1, sm2);
      run_sector($sformatf("sm1 offset %0d", (sm1_last % L)), EXPECT_SM1, 3, END_OK, NEVER);
      build_stream(lead, 200, 64, sm_len, sm1, sm2);
      damage_mark(sm1_last, sm_len, 1);
      run_sector($sformatf("sm2 offset %0d", (sm2_last % L)), EXPECT_SM2, 3, END_OK, NEVER);
    end

    // Copies of SM2 after SM1 never move the data field
    build_stream(2, 200, 64, sm_len, sm1, sm2);
    copy_mark(gap_first + 3, sm_len, sm2);
    copy_mark(gap_first + 3 * L + 1, sm_len, sm2);
    run_sector("sm2 copies in the gap after sm1", EXPECT_SM1, 3, END_OK, NEVER);

    // Asymmetric target, tolerance 2, longer marks
    sm_len = 24;
    load_zone(6, 16, 10, 256, 128, sm_len, sm1, sm2, 2, 400);
    build_stream(3, 256, 128, sm_len, sm1, sm2);
    damage_mark(sm1_last, sm_len, 2);
    run_sector("sm1 with two errors at tolerance 2", EXPECT_SM1, 5, END_OK, NEVER);
    build_stream(3, 256, 128, sm_len, sm1, sm2);
    damage_mark(sm1_last, sm_len, 3);
    damage_mark(sm2_last, sm_len, 2);
    run_sector("sm1 with three errors, sm2 with two", EXPECT_SM2, 5, END_OK, NEVER);
    build_stream(1, 256, 128, sm_len, sm1, sm2);
    damage_mark(sm1_last, sm_len, 3);
    damage_mark(sm2_last, sm_len, 3);
    run_sector("both marks with three errors", EXPECT_CLOSE, NEVER, END_SYNC_TIMEOUT, NEVER);

    // Marked samples are errors whatever their values
    build_stream(2, 256, 128, sm_len, sm1, sm2);
    erase_mark(sm1_last, sm_len, 2);
    run_sector("sm1 with two marked samples at tolerance 2", EXPECT_SM1, 5, END_OK, NEVER);
    build_stream(2, 256, 128, sm_len, sm1, sm2);
    erase_mark(sm1_last, sm_len, 3);
    run_sector("sm1 with three marked samples", EXPECT_SM2, 5, END_OK, NEVER);

    // Timeout at its exact clock
    sm_len = 32;
    load_zone(6, 16, 10, 200, 64, sm_len, sm1, sm2, 1, 60);
    build_stream(2, 200, 64, sm_len, sm1, sm2);
    damage_mark(sm1_last, sm_len, 2);
    damage_mark(sm2_last, sm_len, 2);
    run_sector("timeout", EXPECT_CLOSE, NEVER, END_SYNC_TIMEOUT, sync_closed_at(
               cyc + 2 + 4 + GATE_REG) + 1);

    // Whole sectors to the last beat
    load_zone(8, 16, 8, 200, 64, 16, sm1, sm2, 1, 400);
    build_stream(5 % L, 200, 64, 16, sm1, sm2);
    run_sector("whole sector framed by sm1", EXPECT_SM1, NEVER, END_OK, NEVER);
    build_stream(2 % L, 200, 64, 16, sm1, sm2);
    damage_mark(sm1_last, 16, 4);
    run_sector("whole sector framed by sm2", EXPECT_SM2, NEVER, END_OK, NEVER);

    // Tone that comes late must hold before the start
    tone_lag = 7;
    build_stream(3, 200, 64, 16, sm1, sm2);
    run_sector("tone held after a late rise", EXPECT_SM1, 2, END_OK, NEVER);

    // Gate dropped in each state
    load_zone(8, 16, 8, 200, 64, 16, sm1, sm2, 0, 400);
    build_stream(0, 200, 64, 16, sm1, sm2);
    tone_from = NEVER;
    run_sector("gate drop while waiting for the tone", EXPECT_CLOSE, 6, END_NO_TONE,
               cyc + 2 + 4 + 6 + GATE_REG + 1);
    tone_from = NEVER;
    run_sector("tone limit", EXPECT_CLOSE, NEVER, END_NO_TONE,
               cyc + 2 + 4 + GATE_REG + 3 + (200 / L + 16) + 1);
    run_sector("gate drop before lock", EXPECT_CLOSE, 8, END_GATE_DROP,
               cyc + 2 + 4 + 8 + GATE_REG + 1);
    run_sector("gate drop before the mark", EXPECT_CLOSE, 18, END_GATE_DROP,
               cyc + 2 + 4 + 18 + GATE_REG + 1);
    want_restore = 1'b0;
    run_sector("gate drop before the first beat", EXPECT_CLOSE, (sm1_last + STREAM_LAG) / L + 8,
               END_GATE_DROP, cyc + 2 + 4 + (sm1_last + STREAM_LAG) / L + 8 + GATE_REG + 1);

    // Gates refused at the start
    zone_busy = 1'b1;
    run_sector("busy zone", EXPECT_CLOSE, NEVER, END_NO_ZONE, cyc + 2 + 4 + GATE_REG + 3);
    zone_busy = 1'b0;
    set.valid = 1'b0;
    run_sector("invalid set", EXPECT_CLOSE, NEVER, END_NO_ZONE, cyc + 2 + 4 + GATE_REG + 3);
    set.valid = 1'b1;
    write_gate_mode = 1'b1;
    run_sector("both gates", EXPECT_CLOSE, NEVER, END_ABORTED, cyc + 2 + 4 + GATE_REG + 3);
    write_gate_mode = 1'b0;
    want_restore    = 1'b1;
    refuse_mode = 1'b1;
    run_sector("record queue full", EXPECT_NOTHING, NEVER, END_OK, NEVER);
    refuse_mode = 1'b0;
    build_stream(1, 200, 64, 16, sm1, sm2);
    run_sector("sector after a refusal", EXPECT_SM1, 2, END_OK, NEVER);

    // Channel reset in mid-data with the gate held high
    build_stream(0, 200, 64, 16, sm1, sm2);
    clear_observations();
    wait_clocks(2);
    gate_on   = cyc + 4;
    gate_off  = NEVER;
    tone_from = gate_on - 10;
    wait (seen_first != NEVER);
    wait_clocks(20);
    reset_at  = cyc + 2;
    reset_len = 3;
    wait_clocks(10);
    check(!idle && !loop_ctl.gate && !cap_req.beat, "reset: sequencer stopped with the gate high");
    seen_open = NEVER;
    wait_clocks(20);
    check(seen_open == NEVER, "reset: gate high at reset release is not taken");
    gate_off = cyc + 1;
    wait_clocks(4);
    check(idle == 1'b1, "reset: idle after the gate fell");
    build_stream(2, 200, 64, 16, sm1, sm2);
    run_sector("sector after a reset", EXPECT_SM1, 2, END_OK, NEVER);

    // Cases from the model
    run_vectors();

    $display("%s: finished with %0d errors", NAME, errors);
    done = 1'b1;
  end

endmodule
