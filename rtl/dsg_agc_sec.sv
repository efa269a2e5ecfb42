// Secondary reader gain loop

// Assertions are disabled by the reset, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_agc_sec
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
    input  logic                                     fallback_start,
    input  logic                                     fallback,
    input  logic                                     dfe_valid,
    input  logic          [CFG.lanes-1:0][SMP_W-1:0] sec_sample,
    input  logic          [CFG.lanes-1:0]            sec_erasure,
    input  logic                                     eq_valid,
    output logic          [   GAIN_W-1:0]            sec_gain
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned OWN_DELAY = 4;
  localparam int unsigned AMP_ERR_W = SMP_W + 2;
  localparam int unsigned ASUM_W = 12;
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
  logic              two_reader;
  logic [GEAR_W-1:0] settle_count;

  assign flush = set_load || loop_ctl.restore;
  assign two_reader = (CFG.readers > 1) && set.zone.two_reader;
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

  // Gain step, logarithm, skipped after a fallback start
  logic signed [GSTEP_W-1:0] gain_step;
  logic                      step_q;
  logic                      step_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_step <= '0;
      step_q    <= 1'b0;
      step_qq   <= 1'b0;
    end else begin
      gain_step <= tone_gain_step(tone_mag);
      step_q    <= loop_ctl.start && two_reader && !fallback_start;
      step_qq   <= step_q;
    end
  end

  // Align the own samples with eq_valid and loop_ctl, as the offset loop does
  logic [OWN_DELAY-1:0][LANES-1:0][SMP_W-1:0] own_sample;
  logic [OWN_DELAY-1:0][LANES-1:0]            own_erasure;
  logic [OWN_DELAY-1:0]                       own_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_sample  <= '0;
      own_erasure <= '0;
      own_valid   <= '0;
    end else begin
      own_sample  <= {own_sample[OWN_DELAY-2:0], sec_sample};
      own_erasure <= {own_erasure[OWN_DELAY-2:0], sec_erasure};
      own_valid   <= {own_valid[OWN_DELAY-2:0], dfe_valid};
    end
  end

  // Amplitude error per lane
  logic signed [LANES-1:0][AMP_ERR_W-1:0] amp_err;
  logic                                   amp_en1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_err <= '0;
      amp_en1 <= 1'b0;
    end else begin
      amp_en1 <= eq_valid && loop_ctl.gate && started && (gear_count >= settle_count)
                 && !loop_ctl.hold && !ta_active && two_reader && !fallback && !flush;
      for (int l = 0; l < LANES; l++) begin
        logic signed [    SMP_W-1:0] x;
        logic        [AMP_ERR_W-1:0] size;
        x = $signed(own_sample[OWN_DELAY-1][l]);
        size = x[SMP_W-1] ? AMP_ERR_W'(-x) : AMP_ERR_W'(x);
        if (own_erasure[OWN_DELAY-1][l]) begin
          amp_err[l] <= '0;
        end else begin
          amp_err[l] <= $signed(size) - $signed(AMP_ERR_W'(set.zone.sec_amp_target));
        end
      end
    end
  end

  // Amplitude error sum, with the shift of the next clock
  logic signed [ ASUM_W-1:0] amp_sum;
  logic                      amp_en2;
  logic        [SHIFT_W-1:0] amp_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_sum   <= '0;
      amp_en2   <= 1'b0;
      amp_shift <= '0;
    end else begin
      logic signed [ASUM_W-1:0] sum;
      sum = '0;
      for (int l = 0; l < LANES; l++) begin
        sum = sum + ASUM_W'($signed(amp_err[l]));
      end
      amp_sum   <= sum;
      amp_en2   <= amp_en1 && !flush;
      amp_shift <= set.zone.sec_agc_shift;
    end
  end

  // Gain accumulator
  logic signed [DELTA_W-1:0] gain_delta;
  logic signed [DELTA_W-1:0] acc_sum;
  logic        [  ACC_W-1:0] gain_acc;
  logic        [  ACC_W-1:0] saved_acc;
  logic        [  ACC_W-1:0] acc_next;

  assign gain_delta = (DELTA_W'(amp_sum) <<< 8) >>> amp_shift;

  always_comb begin
    acc_sum = $signed(DELTA_W'(gain_acc)) - (amp_en2 ? gain_delta : '0) +
        (step_qq ? DELTA_W'($signed({gain_step, {FRAC_W{1'b0}}})) : '0);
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
        gain_acc  <= {set.zone.sec_gain_init, {FRAC_W{1'b0}}};
        saved_acc <= {set.zone.sec_gain_init, {FRAC_W{1'b0}}};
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

  assign sec_gain = gain_acc[ACC_W-1:FRAC_W];

  // Inputs and bits that this unit does not read
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{set, loop_ctl, corr, gate_q, own_valid[OWN_DELAY-1]};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // Shadow registers for the checks
  logic [LANES-1:0] lane_marked;
  logic             took_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_marked <= '0;
      took_valid  <= 1'b0;
    end else begin
      lane_marked <= own_erasure[OWN_DELAY-1];
      took_valid  <= own_valid[OWN_DELAY-1];
    end
  end

  // No marked sample enters the amplitude sum
  for (genvar l = 0; l < LANES; l++) begin : g_unmarked
    a_amp_sum_unmarked :
    assert property (@(posedge clk) disable iff (!rst_n) lane_marked[l] |-> (amp_err[l] == '0))
    else $error("marked sample in the secondary amplitude sum");
  end

  // An update takes a sample that the secondary's DFE marked valid
  a_update_valid :
  assert property (@(posedge clk) disable iff (!rst_n) amp_en1 |-> took_valid)
  else $error("secondary gain update on a sample without dfe_valid");

  a_set_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) !set_load |-> $stable(set))
  else $error("zone set changed without set_load");

  // Accumulator saturates and never wraps
  a_gain_down :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!flush && !srv_hold && !step_qq && amp_en2 && gain_delta > 0) |=> (gain_acc <= $past(
      gain_acc
  )))
  else $error("secondary gain accumulator wrapped upward");

  a_gain_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!flush && !srv_hold && !step_qq && amp_en2 && gain_delta < 0) |=> (gain_acc >= $past(
      gain_acc
  )))
  else $error("secondary gain accumulator wrapped downward");

  a_held_without_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!flush && !step_qq && !amp_en2) |=> (gain_acc == $past(
      gain_acc
  )))
  else $error("secondary gain moved without an update");

  // A one-reader zone keeps the code that the set loaded
  a_one_reader_held :
  assert property (@(posedge clk) disable iff (!rst_n) (!two_reader && !flush && !$past(
      set_load
  )) |=> $stable(
      gain_acc
  ))
  else $error("secondary gain moved in a one-reader zone");

  a_servo_held :
  assert property (@(posedge clk) disable iff (!rst_n) (srv_hold && !flush) |=> $stable(gain_acc))
  else $error("secondary gain moved in a servo wedge");
`endif

endmodule
// verilator lint_on SYNCASYNCNET
