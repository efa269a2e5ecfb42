// Timing recovery

// Assertions are disabled by the reset, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_tim
  import dsg_pkg::*;
  import dsg_acq_table_pkg::*;
  import dsg_agc_pkg::CORR_W;
  import dsg_agc_pkg::LOG_W;
  import dsg_agc_pkg::log_code;
  import dsg_agc_pkg::magnitude;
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
    input  dsg_corr_t                                corr,
    input  logic                                     eq_valid,
    input  logic          [CFG.lanes-1:0][ EQ_W-1:0] eq_sample,
    input  logic          [CFG.lanes-1:0][ EQ_W-1:0] eq_level,
    input  logic          [CFG.lanes-1:0][ERR_W-1:0] eq_err,
    input  logic          [CFG.lanes-1:0]            eq_erasure,
    output logic          [  PHASE_W-1:0]            fe_phase
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned REF_W = 9;
  localparam int unsigned PROD_W = EQ_W + REF_W;
  localparam int unsigned TED_W = 20;
  localparam int unsigned FRAC_W = 12;
  localparam int unsigned ACC_W = PHASE_W + FRAC_W;
  localparam int unsigned DELTA_W = 30;
  localparam int unsigned FIR_SUM_W = TAP_W + 3;
  localparam int unsigned SETTLE = 10;
  localparam int MAX_MOVE = 63 * (2 ** FRAC_W);

  // Quadrant fold of a vector into the logarithms of its two legs
  typedef struct packed {
    logic             zero;
    logic [LOG_W-1:0] log_u;
    logic [LOG_W-1:0] log_v;
  } fold_t;

  function automatic fold_t fold_vector(input logic signed [CORR_W-1:0] x,
                                        input logic signed [CORR_W-1:0] y);
    logic  [CORR_W-1:0] ax;
    logic  [CORR_W-1:0] ay;
    logic               same;
    fold_t              result;
    ax = magnitude(x);
    ay = magnitude(y);
    same = (x > 0 && y >= 0) || (x < 0 && y <= 0);
    result.zero = (ax == '0) || (ay == '0);
    result.log_u = same ? log_code(ax) : log_code(ay);
    result.log_v = same ? log_code(ay) : log_code(ax);
    return result;
  endfunction

  function automatic logic [PHASE_W-1:0] fold_angle(input fold_t f);
    logic signed [    LOG_W:0] diff;
    logic        [    LOG_W:0] distance;
    logic        [        7:0] index;
    logic        [PHASE_W-1:0] angle;
    diff = $signed({1'b0, f.log_u}) - $signed({1'b0, f.log_v});
    distance = diff[LOG_W] ? (LOG_W + 1)'(-diff) : (LOG_W + 1)'(diff);
    distance = distance + (LOG_W + 1)'(2);
    index = (distance > (LOG_W + 1)'(1023)) ? 8'd255 : distance[9:2];
    angle = ACQ_ATAN[index];
    if (f.zero) return '0;
    return diff > 0 ? angle : PHASE_W'(-angle);
  endfunction

  // Loop control copies
  logic              gate_q;
  logic              started;
  logic [GEAR_W-1:0] gear_count;
  logic              gate_rise;
  logic              flush;

  logic [GEAR_W-1:0] settle_count;

  assign flush = set_load || loop_ctl.restore;
  assign settle_count = GEAR_W'(SETTLE) + GEAR_W'(reader_wait(set.zone, CFG));

  dsg_loop_track u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .loop_ctl  (loop_ctl),
      .gate_q    (gate_q),
      .gate_rise (gate_rise),
      .started   (started),
      .gear_count(gear_count)
  );

  // Phase step, zone vectors
  logic signed [TGT_W+2:0] target_x;
  logic signed [TGT_W+2:0] target_y;
  logic signed [FIR_SUM_W-1:0] fir_x;
  logic signed [FIR_SUM_W-1:0] fir_y;

  // Register the target and tap vectors, which change only with set_load. A start must
  // therefore come at least three clocks after set_load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_x <= '0;
      target_y <= '0;
      fir_x    <= '0;
      fir_y    <= '0;
    end else begin
      logic signed [FIR_SUM_W-1:0] sum_x;
      logic signed [FIR_SUM_W-1:0] sum_y;
      sum_x = '0;
      sum_y = '0;
      for (int n = 0; n < CFG.taps; n++) begin
        logic signed [FIR_SUM_W-1:0] tap;
        tap = FIR_SUM_W'($signed(set.zone.tap_init[n]));
        case (n % 4)
          0: sum_x = sum_x + tap;
          1: sum_y = sum_y - tap;
          2: sum_x = sum_x - tap;
          default: sum_y = sum_y + tap;
        endcase
      end
      target_x <= (TGT_W + 3)'($signed(
          set.zone.target_g0
      )) - (TGT_W + 3)'($signed(
          set.zone.target_g1
      )) - (TGT_W + 3)'($signed(
          set.zone.target_g2
      ));
      target_y <= (TGT_W + 3)'($signed(
          set.zone.target_g2
      )) - (TGT_W + 3)'($signed(
          set.zone.target_g0
      )) - (TGT_W + 3)'($signed(
          set.zone.target_g1
      ));
      fir_x <= sum_x;
      fir_y <= sum_y;
    end
  end

  // Phase step, fold stage
  fold_t meas_fold;
  fold_t target_fold;
  fold_t fir_fold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_fold   <= '0;
      target_fold <= '0;
      fir_fold    <= '0;
    end else begin
      meas_fold   <= fold_vector(corr.in_phase, corr.quadrature);
      target_fold <= fold_vector(CORR_W'(target_x), CORR_W'(target_y));
      fir_fold    <= fold_vector(CORR_W'(fir_x), CORR_W'(fir_y));
    end
  end

  // Phase step, angle stage
  logic [PHASE_W-1:0] phi_meas;
  logic [PHASE_W-1:0] phi_target;
  logic [PHASE_W-1:0] phi_fir;
  logic [PHASE_W-1:0] phi_ref;
  logic               start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phi_meas   <= '0;
      phi_target <= '0;
      phi_fir    <= '0;
      phi_ref    <= '0;
      start_q    <= 1'b0;
    end else begin
      phi_meas   <= fold_angle(meas_fold);
      phi_target <= fold_angle(target_fold);
      phi_fir    <= fold_angle(fir_fold);
      phi_ref    <= phi_target - phi_fir;
      start_q    <= loop_ctl.start;
    end
  end

  logic signed [PHASE_W-1:0] phase_diff;
  logic signed [PHASE_W-1:0] phase_step;

  assign phase_diff = $signed(phi_ref - phi_meas);
  assign phase_step = (phase_diff == -64) ? -PHASE_W'(63) : phase_diff;

  // Detector input register
  logic        [LANES-1:0][ EQ_W-1:0] ted_y;
  logic signed [LANES-1:0][REF_W-1:0] ted_r;
  logic        [LANES-1:0]            ted_mark;
  logic        [ EQ_W-1:0]            prev_y;
  logic signed [REF_W-1:0]            prev_r;
  logic                               prev_mark;
  logic                               ted_en1;
  logic                               ted_trk1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ted_y     <= '0;
      ted_r     <= '0;
      ted_mark  <= '0;
      prev_y    <= '0;
      prev_r    <= '0;
      prev_mark <= 1'b0;
      ted_en1   <= 1'b0;
      ted_trk1  <= 1'b0;
    end else begin
      ted_en1 <= eq_valid && loop_ctl.gate && started && (gear_count >= settle_count)
                 && !loop_ctl.hold && !ta_active && !flush;
      if (eq_valid) begin
        prev_y    <= ted_y[LANES-1];
        prev_r    <= ted_r[LANES-1];
        prev_mark <= ted_mark[LANES-1];
        ted_mark  <= eq_erasure;
        ted_trk1 <= gear_count >= set.zone.tim_gear;
        for (int l = 0; l < LANES; l++) begin
          ted_y[l] <= eq_sample[l];
          ted_r[l] <= REF_W'($signed(eq_sample[l])) - REF_W'($signed(eq_err[l]));
        end
      end
    end
  end

  // Detector products
  logic signed [  LANES-1:0][PROD_W:0] prod_diff;
  logic                                ted_en2;
  logic                                ted_trk2;
  logic        [SHIFT_W-1:0]           ki2;
  logic signed [  TED_W-1:0]           bias2;
  logic        [  TED_W-1:0]           mask2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_diff <= '0;
      ted_en2   <= 1'b0;
      ted_trk2  <= 1'b0;
      ki2       <= '0;
      bias2     <= '0;
      mask2     <= '0;
    end else begin
      logic [SHIFT_W-1:0] ki;
      ki = ted_trk1 ? set.zone.tim_ki_trk : set.zone.tim_ki_acq;
      ki2   <= ki;
      bias2 <= (ki == '0) ? '0 : TED_W'(1) <<< (ki - 1'b1);
      mask2 <= (TED_W'(1) << ki) - 1'b1;

      for (int l = 0; l < LANES; l++) begin
        logic signed [ EQ_W-1:0] y_prev;
        logic signed [REF_W-1:0] r_prev;
        logic                    mark_prev;
        y_prev = (l == 0) ? $signed(prev_y) : $signed(ted_y[(l+LANES-1)%LANES]);
        r_prev = (l == 0) ? prev_r : $signed(ted_r[(l+LANES-1)%LANES]);
        mark_prev = (l == 0) ? prev_mark : ted_mark[(l+LANES-1)%LANES];
        // Take the lane's difference here so the sum stage adds half as many terms
        if (ted_mark[l] || mark_prev) begin
          prod_diff[l] <= '0;
        end else begin
          prod_diff[l] <= (PROD_W + 1)'($signed(ted_y[l]) * r_prev) -
              (PROD_W + 1)'(y_prev * $signed(ted_r[l]));
        end
      end
      ted_en2  <= ted_en1 && !flush;
      ted_trk2 <= ted_trk1;
    end
  end

  // Detector sum and loop filter terms. The gains are applied here and in the
  // product stage, so that the accumulator stage starts at registers. The set
  // changes only with set_load, which flushes the loop for the clocks that would
  // see the old gains.
  logic signed [DELTA_W-1:0] prop_term;
  logic signed [  TED_W-1:0] int_biased;
  logic                      int_neg;
  logic        [SHIFT_W-1:0] int_shift;
  logic        [  TED_W-1:0] int_mask;
  logic                      ted_en3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_term  <= '0;
      int_biased <= '0;
      int_neg    <= 1'b0;
      int_shift  <= '0;
      int_mask   <= '0;
      ted_en3    <= 1'b0;
    end else begin
      logic signed [  TED_W-1:0] sum;
      logic signed [  TED_W-1:0] biased;
      logic        [SHIFT_W-1:0] kp;
      sum    = '0;
      biased = bias2;
      for (int l = 0; l < LANES; l++) begin
        sum    = sum + TED_W'($signed(prod_diff[l]));
        biased = biased + TED_W'($signed(prod_diff[l]));
      end
      kp = ted_trk2 ? set.zone.tim_kp_trk : set.zone.tim_kp_acq;

      // Zero the proportional term when the loop does not update
      if (ted_en2 && !flush) begin
        prop_term <= (DELTA_W'(sum) <<< 8) >>> kp;
      end else begin
        prop_term <= '0;
      end

      // Round the integral step half away from zero; a floored shift ratchets freq negative on
      // noise. The half is added here and the extra one of a negative sum after the shift.
      int_biased <= biased;
      int_neg    <= (sum < 0) && (ki2 != '0);
      int_shift  <= ki2;
      int_mask   <= mask2;
      ted_en3    <= ted_en2 && !flush;
    end
  end

  // Frequency step
  logic        [ ACC_W-1:0] phase_acc;
  logic signed [FREQ_W-1:0] freq;
  logic signed [ TED_W-1:0] int_floor;
  logic signed [ TED_W-1:0] int_term;
  logic                     int_borrow;
  logic signed [FREQ_W+4:0] freq_sum;
  logic signed [FREQ_W-1:0] freq_next;

  // Subtracting one before a floored shift lowers the result only where the shifted-out bits are 0
  assign int_borrow = int_neg && ((int_biased & int_mask) == '0);
  assign int_floor  = int_biased >>> int_shift;
  assign int_term   = int_floor - TED_W'(int_borrow);
  assign freq_sum   = (FREQ_W + 5)'(freq) + (FREQ_W + 5)'(int_term);

  always_comb begin
    if (freq_sum > (FREQ_W + 5)'(2 ** (FREQ_W - 1) - 1)) begin
      freq_next = FREQ_W'(2 ** (FREQ_W - 1) - 1);
    end else if (freq_sum < -(FREQ_W + 5)'(2 ** (FREQ_W - 1))) begin
      freq_next = FREQ_W'(-(2 ** (FREQ_W - 1)));
    end else begin
      freq_next = FREQ_W'(freq_sum);
    end
  end

  // Phase accumulator and frequency register
  logic        [  ACC_W-1:0] saved_phase;
  logic signed [ FREQ_W-1:0] saved_freq;
  logic        [  ACC_W-1:0] load_target;
  logic signed [  ACC_W-1:0] load_diff;
  logic        [  ACC_W-1:0] load_next;
  logic signed [DELTA_W-1:0] move_idle;
  logic signed [DELTA_W-1:0] move_run;
  logic        [  ACC_W-1:0] free_idle;
  logic        [  ACC_W-1:0] free_run;
  logic        [  ACC_W-1:0] next_idle;
  logic        [  ACC_W-1:0] next_run;
  logic        [  ACC_W-1:0] phase_next;
  logic signed [DELTA_W-1:0] step_term;
  logic                      run;

  assign run = loop_ctl.gate && started;
  assign step_term = start_q ? DELTA_W'($signed({phase_step, {FRAC_W{1'b0}}})) : '0;

  // Move the phase by at most MAX_MOVE, from the sum and the wrapped phase it gives
  function automatic logic [ACC_W-1:0] clamp_move(input logic [ACC_W-1:0] from,
                                                  input logic signed [DELTA_W-1:0] sum,
                                                  input logic [ACC_W-1:0] wrapped);
    if (sum > DELTA_W'(MAX_MOVE)) begin
      return from + ACC_W'(MAX_MOVE);
    end else if (sum < -DELTA_W'(MAX_MOVE)) begin
      return from - ACC_W'(MAX_MOVE);
    end
    return wrapped;
  endfunction

  // Add the terms to the phase beside their clamp tests, for a load and for the loop
  // with and without the frequency. The loop controls and set_load come from other
  // units, so they only pick the result at the end.
  always_comb begin
    load_target = set_load ? '0 : saved_phase;
    load_diff = $signed(load_target - phase_acc);
    load_next = clamp_move(phase_acc, DELTA_W'(load_diff), load_target);

    move_idle = DELTA_W'(prop_term) + step_term;
    free_idle = phase_acc + ACC_W'(prop_term) + ACC_W'(step_term);
    next_idle = clamp_move(phase_acc, move_idle, free_idle);

    move_run = DELTA_W'(freq) + DELTA_W'(prop_term) + step_term;
    free_run = phase_acc + ACC_W'(DELTA_W'(freq)) + ACC_W'(prop_term) + ACC_W'(step_term);
    next_run = clamp_move(phase_acc, move_run, free_run);

    if (flush) begin
      phase_next = load_next;
    end else if (run) begin
      phase_next = next_run;
    end else begin
      phase_next = next_idle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_acc   <= '0;
      freq        <= '0;
      saved_phase <= '0;
      saved_freq  <= '0;
    end else begin
      if (!srv_hold) begin
        phase_acc <= phase_next;
      end
      if (set_load) begin
        freq        <= set.zone.tim_freq;
        saved_phase <= '0;
        saved_freq  <= set.zone.tim_freq;
      end else if (loop_ctl.restore) begin
        freq <= saved_freq;
      end else begin
        if (ted_en3 && !srv_hold) begin
          freq <= freq_next;
        end
        if (gate_rise) begin
          saved_phase <= phase_acc;
          saved_freq  <= freq;
        end
      end
    end
  end

  assign fe_phase = phase_acc[ACC_W-1:FRAC_W];

  // Inputs and bits that this unit does not read
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{set, loop_ctl, corr, eq_level, gate_q};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // Marks of the registered products
  logic [LANES-1:0] pair_marked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_marked <= '0;
    end else begin
      pair_marked <= ted_mark | {ted_mark[LANES-2:0], prev_mark};
    end
  end

  // No marked output enters the detector sum
  for (genvar l = 0; l < LANES; l++) begin : g_unmarked
    a_ted_sum_unmarked :
    assert property (@(posedge clk) disable iff (!rst_n) pair_marked[l] |-> (prod_diff[l] == '0))
    else $error("marked output in the timing detector sum");
  end

  // Gains are selected a clock early, which holds only while the set changes with set_load
  a_set_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) !set_load |-> $stable(set))
  else $error("zone set changed without set_load");

  // The zone vectors reach phi_ref four clocks after set_load
  a_start_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    set_load |-> !loop_ctl.start ##1 !loop_ctl.start ##1 !loop_ctl.start)
  else $error("start within three clocks of set_load");

  // Front end follows the short way round
  a_phase_move :
  assert property (@(posedge clk) disable iff (!rst_n) (fe_phase - $past(fe_phase)) != 7'h40)
  else $error("fe_phase moved by 64 codes");

  a_servo_held :
  assert property (@(posedge clk) disable iff (!rst_n) srv_hold |=> $stable(
      phase_acc
  ) && $stable(
      freq
  ))
  else $error("timing loop moved in a servo wedge");

  a_freq_sat :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ted_en3 && !flush && int_term > 0) |=> ($signed(
      freq
  ) >= $past(
      $signed(freq)
  )))
  else $error("frequency register wrapped");
`endif

endmodule
// verilator lint_on SYNCASYNCNET
