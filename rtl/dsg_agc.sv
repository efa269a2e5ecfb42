// Gain loop

// Assertions are disabled by the reset, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_agc
  import dsg_pkg::*;
  import dsg_agc_pkg::*;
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
    input  logic          [CFG.lanes-1:0][ EQ_W-1:0] eq_level,
    input  logic          [CFG.lanes-1:0][ERR_W-1:0] eq_err,
    input  logic          [CFG.lanes-1:0]            eq_erasure,
    output logic          [   GAIN_W-1:0]            fe_gain
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LANE_ERR_W = ERR_W + 1;
  localparam int unsigned ESUM_W = 12;
  localparam int unsigned FRAC_W = 12;
  localparam int unsigned ACC_W = GAIN_W + FRAC_W;
  localparam int unsigned DELTA_W = 24;
  localparam int unsigned SETTLE = 10;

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

  // Gain step, magnitude legs
  legs_t legs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      legs <= '0;
    end else begin
      legs <= tone_legs(corr.in_phase, corr.quadrature);
    end
  end

  // Gain step, magnitude estimate
  logic [MAG_W-1:0] tone_mag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_mag <= '0;
    end else begin
      tone_mag <= tone_magnitude(legs);
    end
  end

  // Gain step, logarithm
  logic signed [GSTEP_W-1:0] gain_step;
  logic                      start_q;
  logic                      start_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_step <= '0;
      start_q   <= 1'b0;
      start_qq  <= 1'b0;
    end else begin
      gain_step <= tone_gain_step(tone_mag);
      start_q   <= loop_ctl.start;
      start_qq  <= start_q;
    end
  end

  // Gain error per lane
  logic signed [LANES-1:0][LANE_ERR_W-1:0] lane_err;
  logic                                    err_en1;
  logic                                    err_trk1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_err <= '0;
      err_en1  <= 1'b0;
      err_trk1 <= 1'b0;
    end else begin
      err_en1 <= eq_valid && loop_ctl.gate && started && (gear_count >= settle_count)
                 && !loop_ctl.hold && !ta_active && !flush;
      err_trk1 <= gear_count >= set.zone.agc_gear;
      for (int l = 0; l < LANES; l++) begin
        logic signed [LANE_ERR_W-1:0] err;
        logic signed [      EQ_W-1:0] level;
        err   = LANE_ERR_W'($signed(eq_err[l]));
        level = $signed(eq_level[l]);
        if (eq_erasure[l]) begin
          lane_err[l] <= '0;
        end else if (level > 0) begin
          lane_err[l] <= err;
        end else if (level < 0) begin
          lane_err[l] <= -err;
        end else begin
          lane_err[l] <= '0;
        end
      end
    end
  end

  // Gain error sum, with the shift of the next clock
  logic signed [ ESUM_W-1:0] err_sum;
  logic                      err_en2;
  logic        [SHIFT_W-1:0] gain_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_sum    <= '0;
      err_en2    <= 1'b0;
      gain_shift <= '0;
    end else begin
      logic signed [ESUM_W-1:0] sum;
      sum = '0;
      for (int l = 0; l < LANES; l++) begin
        sum = sum + ESUM_W'($signed(lane_err[l]));
      end
      err_sum <= sum;
      err_en2 <= err_en1 && !flush;
      // Select the shift here so that the accumulator stage starts at a register. The
      // set changes only with set_load, which flushes the loop for the next clocks.
      gain_shift <= err_trk1 ? set.zone.agc_trk : set.zone.agc_acq;
    end
  end

  // Gain accumulator
  logic signed [DELTA_W-1:0] gain_delta;
  logic signed [DELTA_W-1:0] acc_sum;
  logic        [  ACC_W-1:0] gain_acc;
  logic        [  ACC_W-1:0] saved_acc;
  logic        [  ACC_W-1:0] acc_next;

  assign gain_delta = (DELTA_W'(err_sum) <<< 8) >>> gain_shift;

  always_comb begin
    acc_sum = $signed(DELTA_W'(gain_acc)) - (err_en2 ? gain_delta : '0) +
        (start_qq ? DELTA_W'($signed({gain_step, {FRAC_W{1'b0}}})) : '0);
    if (acc_sum < 0) begin
      acc_next = '0;
    end else if (acc_sum > DELTA_W'(2 ** ACC_W - 1)) begin
      acc_next = '1;
    end else begin
      acc_next = ACC_W'(acc_sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_acc  <= '0;
      saved_acc <= '0;
    end else begin
      if (set_load) begin
        gain_acc  <= {set.zone.gain_init, {FRAC_W{1'b0}}};
        saved_acc <= {set.zone.gain_init, {FRAC_W{1'b0}}};
      end else if (loop_ctl.restore) begin
        gain_acc <= saved_acc;
      end else if (!srv_hold) begin
        gain_acc <= acc_next;
        if (gate_rise) begin
          saved_acc <= gain_acc;
        end
      end
    end
  end

  // Drive the servo gain in the clock after each held clock
  logic              servo_on;
  logic [GAIN_W-1:0] servo_gain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      servo_on   <= 1'b0;
      servo_gain <= '0;
    end else begin
      servo_on   <= srv_hold;
      servo_gain <= set.glb.srv.gain;
    end
  end

  assign fe_gain = servo_on ? servo_gain : gain_acc[ACC_W-1:FRAC_W];

  // Inputs and bits that this unit does not read
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{set, loop_ctl, corr, gate_q};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // Marks of the registered lane errors
  logic [LANES-1:0] lane_marked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_marked <= '0;
    end else begin
      lane_marked <= eq_erasure;
    end
  end

  // No marked output enters the gain error sum
  for (genvar l = 0; l < LANES; l++) begin : g_unmarked
    a_gain_sum_unmarked :
    assert property (@(posedge clk) disable iff (!rst_n) lane_marked[l] |-> (lane_err[l] == '0))
    else $error("marked output in the gain error sum");
  end

  // Gains are selected a clock early, which holds only while the set changes with set_load
  a_set_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) !set_load |-> $stable(set))
  else $error("zone set changed without set_load");

  // Accumulator saturates and never wraps
  a_gain_down :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!flush && !start_qq && err_en2 && gain_delta > 0) |=> (gain_acc <= $past(
      gain_acc
  )))
  else $error("gain accumulator wrapped upward");

  a_gain_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!flush && !start_qq && err_en2 && gain_delta < 0) |=> (gain_acc >= $past(
      gain_acc
  )))
  else $error("gain accumulator wrapped downward");

  a_step_only_on_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!flush && !start_qq && !err_en2) |=> (gain_acc == $past(
      gain_acc
  )))
  else $error("gain code moved without an update");

  a_servo_gain :
  assert property (@(posedge clk) disable iff (!rst_n) srv_hold |=> (fe_gain == $past(
      set.glb.srv.gain
  )))
  else $error("fe_gain differs from the servo gain after a held clock");

  a_servo_acc_held :
  assert property (@(posedge clk) disable iff (!rst_n) (srv_hold && !set_load) |=> $stable(
      gain_acc
  ))
  else $error("gain accumulator moved in a servo wedge");
`endif

endmodule
// verilator lint_on SYNCASYNCNET
