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
    input  logic                                     fallback_start,
    input  logic                                     fallback,
    input  logic                                     ta_active,
    input  logic                                     srv_hold,
    input  logic                                     dfe_valid,
    input  logic          [CFG.lanes-1:0][SMP_W-1:0] dfe_sample,
    input  logic          [CFG.lanes-1:0]            dfe_erasure,
    input  logic          [CFG.lanes-1:0][SMP_W-1:0] sec_sample,
    input  logic          [CFG.lanes-1:0]            sec_erasure,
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

  localparam int unsigned READERS = CFG.readers;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned TAPS = CFG.taps;
  localparam int unsigned WINDOW = LANES + TAPS - 1;
  localparam int unsigned ACC_FRAC = 14;
  localparam int unsigned ACC_W = TAP_W + ACC_FRAC;

  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic [TAPS-1:0][TAP_W-1:0] taps_t;
  typedef logic signed [ACC_W-1:0] acc_t;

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

  dsg_loop_track u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .loop_ctl  (loop_ctl),
      .gate_q    (gate_q),
      .gate_rise (gate_rise),
      .started   (started),
      .gear_count(gear_count)
  );

  // Decode the reader mode
  logic two_reader;
  logic drop_start;
  logic dropped;
  logic drop_restore;
  logic combining;

  if (READERS > 1) begin : g_mode
    assign two_reader = set.zone.two_reader;
  end else begin : g_one_reader
    assign two_reader = 1'b0;
  end

  assign drop_start = two_reader && fallback_start;
  assign dropped = two_reader && fallback;
  assign combining = two_reader && !fallback;

  assign gate_fall = !loop_ctl.gate && gate_q;
  assign revert = gate_fall && runaway;
  assign drop_restore = gate_fall && dropped;

  // Drop updates in flight whenever the taps are reloaded
  assign flush = set_load || loop_ctl.restore || revert || drop_start || drop_restore;

  // Tap accumulators of both readers
  acc_t  [   TAPS-1:0]                       acc;
  acc_t  [   TAPS-1:0]                       acc_s;

  // Gather the FIR inputs of every reader
  logic  [READERS-1:0][LANES-1:0][SMP_W-1:0] reader_sample;
  logic  [READERS-1:0]                       reader_on;
  logic  [  LANES-1:0]                       joined_erasure;
  taps_t [READERS-1:0]                       tap;

  assign reader_sample[0] = dfe_sample;

  if (READERS > 1) begin : g_secondary_input
    assign reader_sample[1] = sec_sample;
    assign reader_on        = {combining, 1'b1};
    assign joined_erasure   = dfe_erasure | (combining ? sec_erasure : '0);
  end else begin : g_primary_input
    assign reader_on      = 1'b1;
    assign joined_erasure = dfe_erasure;

    assign acc_s          = '0;

    logic unused_secondary;
    assign unused_secondary = ^{fallback_start, fallback, combining, acc_s, sec_sample, sec_erasure};
  end

  // Filter and slice
  logic                                      fir_valid;
  logic [READERS-1:0][WINDOW-1:0][SMP_W-1:0] window;
  logic [  LANES-1:0][  EQ_W-1:0]            slice_sample;
  logic [  LANES-1:0][  EQ_W-1:0]            slice_level;

  dsg_eq_fir #(
      .CFG(CFG)
  ) u_fir (
      .clk         (clk),
      .rst_n       (rst_n),
      .set         (set),
      .dfe_valid   (dfe_valid),
      .sample      (reader_sample),
      .reader_on   (reader_on),
      .tap         (tap),
      .window      (window),
      .fir_valid   (fir_valid),
      .slice_sample(slice_sample),
      .slice_level (slice_level)
  );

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
      eq_valid  <= fir_valid;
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
      .dfe_erasure(joined_erasure),
      .ta_erase   (ta_erase),
      .eq_erasure (eq_erasure)
  );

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

  // Adapt the primary taps
  logic  restore;
  taps_t one_reader_tap;
  taps_t primary_load;

  assign restore = loop_ctl.restore || revert || drop_restore;
  assign one_reader_tap = set.zone.tap_init[TAPS-1:0];
  assign primary_load = two_reader ? set.zone.comb_tap_pri[TAPS-1:0] : one_reader_tap;

  dsg_eq_lms #(
      .CFG      (CFG),
      .CONSTRAIN(1'b1)
  ) u_primary_taps (
      .clk       (clk),
      .rst_n     (rst_n),
      .set       (set),
      .load      (set_load),
      .load_tap  (primary_load),
      .restore   (restore),
      .reload    (drop_start),
      .reload_tap(one_reader_tap),
      .gate_rise (gate_rise),
      .flush     (flush),
      .srv_hold  (srv_hold),
      .live      (lms_live_1),
      .mu        (lms_mu_1),
      .err       (lms_err_1),
      .window    (window[0]),
      .tap_acc   (acc)
  );

  always_comb begin
    for (int i = 0; i < TAPS; i++) begin
      tap[0][i] = acc[i][ACC_W-1:ACC_FRAC];
    end
  end

  // Adapt the secondary taps
  // Every secondary tap adapts and leaks, because together they form the
  // fraction of a bit that the delay line leaves.
  if (READERS > 1) begin : g_secondary
    logic  secondary_live_1;
    taps_t secondary_load;

    assign secondary_load = two_reader ? set.zone.comb_tap_sec[TAPS-1:0] : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        secondary_live_1 <= 1'b0;
      end else begin
        secondary_live_1 <= lms_enable && combining && !flush;
      end
    end

    dsg_eq_lms #(
        .CFG      (CFG),
        .CONSTRAIN(1'b0)
    ) u_secondary_taps (
        .clk       (clk),
        .rst_n     (rst_n),
        .set       (set),
        .load      (set_load),
        .load_tap  (secondary_load),
        .restore   (restore),
        .reload    (drop_start),
        .reload_tap('0),
        .gate_rise (gate_rise),
        .flush     (flush),
        .srv_hold  (srv_hold),
        .live      (secondary_live_1),
        .mu        (lms_mu_1),
        .err       (lms_err_1),
        .window    (window[1]),
        .tap_acc   (acc_s)
    );

    always_comb begin
      for (int i = 0; i < TAPS; i++) begin
        tap[1][i] = acc_s[i][ACC_W-1:ACC_FRAC];
      end
    end

`ifndef SYNTHESIS
    // A one-reader zone keeps the secondary taps at zero
    assert_secondary_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) (set_load && !two_reader) |=> (acc_s == '0));

    assert_secondary_stays_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!set_load && !two_reader && (acc_s == '0)) |=> (acc_s == '0));

    assert_secondary_held_in_fallback :
    assert property (@(posedge clk) disable iff (!rst_n) dropped |-> !secondary_live_1);
`endif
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

  assert_fallback_in_gate :
  assert property (@(posedge clk) disable iff (!rst_n) drop_start |-> loop_ctl.gate);
`endif

endmodule
