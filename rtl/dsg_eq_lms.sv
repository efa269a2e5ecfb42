// Equalizer tap loop of one reader

module dsg_eq_lms
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE,
    parameter bit CONSTRAIN = 1'b1,
    localparam int unsigned ACC_FRAC = 14,
    localparam int unsigned ACC_W = TAP_W + ACC_FRAC
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  dsg_set_t                                     set,
    input  logic                                         load,
    input  logic     [          CFG.taps-1:0][TAP_W-1:0] load_tap,
    input  logic                                         restore,
    input  logic                                         reload,
    input  logic     [          CFG.taps-1:0][TAP_W-1:0] reload_tap,
    input  logic                                         gate_rise,
    input  logic                                         flush,
    input  logic                                         srv_hold,
    input  logic                                         live,
    input  logic     [           SHIFT_W-1:0]            mu,
    input  logic     [         CFG.lanes-1:0][ERR_W-1:0] err,
    input  logic     [CFG.lanes+CFG.taps-2:0][SMP_W-1:0] window,
    output logic     [          CFG.taps-1:0][ACC_W-1:0] tap_acc
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned TAPS = CFG.taps;
  localparam int unsigned CENTER = (TAPS - 1) / 2;
  localparam int unsigned HISTORY = TAPS - 1;
  localparam int unsigned WINDOW = LANES + HISTORY;
  localparam int unsigned LANE_GROUPS = (LANES + 3) / 4;
  localparam bit SIGN_SIGN = (CFG.lms == LMS_SIGN_SIGN);

  // LMS widths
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
  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic signed [LANE_SUM_W-1:0] lane_sum_t;
  typedef logic signed [UPDATE_W-1:0] update_t;

  // Hold the center tap and its two neighbours out of adaptation, so that gain
  // stays with the gain loop and phase with the timing loop.
  function automatic bit constrained(input int unsigned index);
    return CONSTRAIN && (index + 1 >= CENTER) && (index <= CENTER + 1);
  endfunction

  function automatic logic signed [1:0] sign_of(input logic signed [SMP_W-1:0] value);
    if (value > 0) begin
      return 2'sd1;
    end else if (value < 0) begin
      return -2'sd1;
    end
    return 2'sd0;
  endfunction

  // Tap accumulators
  acc_t [TAPS-1:0] acc;

  assign tap_acc = acc;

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
      lms_live_2 <= live && !flush;
      lms_mu_2   <= mu;
      for (int i = 0; i < TAPS; i++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          logic signed [SMP_W-1:0] x;
          x = window_pipe[WINDOW_DELAY-1][HISTORY+lane-i];
          if (SIGN_SIGN) begin
            gradient[i][lane] <= GRAD_W'(sign_of(SMP_W'($signed(err[lane]))) * sign_of(x));
          end else begin
            gradient[i][lane] <= GRAD_W'($signed(err[lane]) * x);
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
        if (load) begin
          acc[i] <= ACC_W'($signed(load_tap[i])) <<< ACC_FRAC;
        end else if (restore) begin
          acc[i] <= acc_saved[i];
        end else if (reload) begin
          acc[i] <= ACC_W'($signed(reload_tap[i])) <<< ACC_FRAC;
        end else if (lms_live_4 && !srv_hold && !constrained(i)) begin
          acc[i] <= acc_next[i];
        end
        if (load) begin
          acc_saved[i] <= ACC_W'($signed(load_tap[i])) <<< ACC_FRAC;
        end else if (gate_rise) begin
          acc_saved[i] <= acc[i];
        end
      end
    end
  end

`ifndef SYNTHESIS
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

  // Assertions
  assert_servo_taps_held :
  assert property (@(posedge clk) disable iff (!rst_n) (srv_hold && !flush) |=> $stable(acc));

  assert_reload_flushes :
  assert property (@(posedge clk) disable iff (!rst_n) (load || restore || reload) |-> flush);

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
