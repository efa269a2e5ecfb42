// Servo demodulator

module dsg_srv
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_BUILD
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  dsg_srv_fmt_t                                fmt,
    input  logic            [SRV_STEP_W-1:0]            step,
    input  logic                                        set_valid,
    input  logic                                        srv_gate,
    input  logic                                        host_in_reset,
    input  logic                                        acq_idle,
    input  logic                                        wr_idle,
    input  logic            [ CFG.lanes-1:0][SMP_W-1:0] dfe_sample,
    input  logic                                        dfe_valid,
    input  logic                                        reader,
    output logic                                        srv_hold,
    output logic                                        srv_idle,
    output logic                                        res_send,
    output dsg_srv_result_t                             res,
    input  logic                                        res_busy
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LEAD_W = $clog2(SRV_DELAY + 3);
  localparam int unsigned DROP_W = $clog2(SRV_DROP_LAT + 1);
  localparam logic [LEAD_W-1:0] LEAD_CLOCKS = LEAD_W'(SRV_DELAY + 1);
  localparam logic [DROP_W-1:0] DROP_LAST = DROP_W'(SRV_DROP_LAT - 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_WAIT
  } state_e;

  // Gate rules
  state_e state;
  state_e state_next;
  logic   gate_reg_next;
  logic   srv_gate_reg;
  logic   gate_q;
  logic   rise;
  logic   taken;
  logic   refused;
  logic   hold_next;

  assign gate_reg_next = srv_gate || host_in_reset;
  assign rise = (state == ST_IDLE) && srv_gate_reg && !gate_q;
  assign taken = rise && set_valid && acq_idle && wr_idle;
  assign refused = rise && set_valid && !(acq_idle && wr_idle);
  assign hold_next = srv_gate_reg && (taken || srv_hold);

  // Wedge end events
  logic            end_valid;
  dsg_srv_status_e end_status;
  logic            ok_event;
  logic            missed_event;
  logic            drop_event;
  logic            res_pending;
  logic            res_handed;

  assign end_valid  = refused || ((state == ST_RUN) && (ok_event || missed_event || drop_event));
  assign res_handed = !res_pending || res_send;

  always_comb begin
    if (refused) begin
      end_status = SRV_REFUSED;
    end else if (ok_event) begin
      end_status = SRV_OK;
    end else if (missed_event) begin
      end_status = SRV_SAM_MISSED;
    end else begin
      end_status = SRV_GATE_DROP;
    end
  end

  always_comb begin
    state_next = state;
    unique case (state)
      ST_IDLE: begin
        if (taken) begin
          state_next = ST_RUN;
        end else if (refused) begin
          state_next = ST_WAIT;
        end
      end
      ST_RUN: begin
        if (end_valid) begin
          state_next = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (res_handed && !srv_gate_reg) begin
          state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  // Hold both gate registers high through a reset and the host reset state
  // A gate that is already up then is taken only after it has fallen and risen
  // again, whatever the zone set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srv_gate_reg <= 1'b1;
      gate_q       <= 1'b1;
    end else begin
      srv_gate_reg <= gate_reg_next;
      gate_q       <= srv_gate_reg || host_in_reset;
    end
  end

  // Wedge control, with idle from the next state and the gate register's next value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      srv_hold    <= 1'b0;
      srv_idle    <= 1'b0;
      res_pending <= 1'b0;
    end else begin
      state       <= state_next;
      srv_hold    <= hold_next;
      srv_idle    <= (state_next == ST_IDLE) && !gate_reg_next;
      res_pending <= end_valid || (res_pending && !res_send);
    end
  end

  // Delay the samples by the clock that the gate register adds
  logic [LANES-1:0][SMP_W-1:0] sample_reg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_reg <= '0;
    end else begin
      sample_reg <= dfe_sample;
    end
  end

  // Hold the format for the wedge
  dsg_srv_fmt_t                 fmt_q;
  logic         [SRV_BIT_W-1:0] pre_first;
  logic         [SRV_BIT_W-1:0] pre_end;
  logic                         start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_q     <= '0;
      pre_first <= '0;
      pre_end   <= '0;
      start_q   <= 1'b0;
    end else begin
      start_q <= taken;
      if (taken) begin
        fmt_q     <= fmt;
        pre_first <= SRV_BIT_W'(fmt.settle);
        pre_end   <= SRV_BIT_W'(fmt.settle) + SRV_BIT_W'(fmt.dft_len);
      end
    end
  end

  // NCO and delay line
  logic        [     LANES-1:0][    SMP_W-1:0] pre_sample;
  logic        [     LANES-1:0][SRV_POS_W-1:0] pre_pos;
  logic                                        pre_gate;
  logic        [     LANES-1:0][    SMP_W-1:0] dly_sample;
  logic        [     LANES-1:0][SRV_POS_W-1:0] dly_pos;
  logic                                        dly_gate;
  logic signed [SRV_FRAC_W+1:0]                beta;

  dsg_srv_nco #(
      .CFG(CFG)
  ) u_nco (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (taken),
      .step      (step),
      .sample    (sample_reg),
      .gate      (hold_next),
      .pre_sample(pre_sample),
      .pre_pos   (pre_pos),
      .pre_gate  (pre_gate),
      .beta      (beta),
      .dly_sample(dly_sample),
      .dly_pos   (dly_pos),
      .dly_gate  (dly_gate)
  );

  // Window multiplexer, preamble first and then the bursts
  logic                                        on_preamble;
  logic         [    LANES-1:0][    SMP_W-1:0] dft_sample;
  logic         [    LANES-1:0][SRV_POS_W-1:0] dft_pos;
  logic                                        dft_gate;
  logic         [SRV_BIT_W-1:0]                win_first;
  logic         [SRV_BIT_W-1:0]                win_end;
  logic                                        win_arm;
  dsg_srv_tag_e                                win_tag;
  logic                                        win_close;
  logic         [SRV_BIT_W-1:0]                burst_first;
  logic         [SRV_BIT_W-1:0]                burst_end;
  logic                                        burst_arm;
  dsg_srv_tag_e                                burst_tag;

  assign dft_sample = on_preamble ? pre_sample : dly_sample;
  assign dft_pos = on_preamble ? pre_pos : dly_pos;
  assign dft_gate = on_preamble ? pre_gate : dly_gate;
  assign win_first = on_preamble ? pre_first : burst_first;
  assign win_end = on_preamble ? pre_end : burst_end;
  assign win_arm = (state == ST_RUN) && (on_preamble || burst_arm);
  assign win_tag = on_preamble ? SRV_TAG_PRE : burst_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_preamble <= 1'b0;
    end else if (taken) begin
      on_preamble <= 1'b1;
    end else if (win_close) begin
      on_preamble <= 1'b0;
    end
  end

  // DFT engine
  logic signed  [SRV_SUM_W-1:0] sum_i;
  logic signed  [SRV_SUM_W-1:0] sum_q;
  logic                         dft_done;
  dsg_srv_tag_e                 dft_tag;

  dsg_srv_dft #(
      .CFG(CFG)
  ) u_dft (
      .clk      (clk),
      .rst_n    (rst_n),
      .sample   (dft_sample),
      .pos      (dft_pos),
      .gate     (dft_gate),
      .win_first(win_first),
      .win_end  (win_end),
      .win_arm  (win_arm),
      .win_tag  (win_tag),
      .win_close(win_close),
      .sum_i    (sum_i),
      .sum_q    (sum_q),
      .done     (dft_done),
      .done_tag (dft_tag)
  );

  // CORDIC
  logic                           cordic_valid;
  logic         [  SRV_MAG_W-1:0] cordic_mag;
  logic         [SRV_ANGLE_W-1:0] cordic_angle;
  dsg_srv_tag_e                   cordic_tag;

  dsg_srv_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dft_done),
      .in_i     (sum_i),
      .in_q     (sum_q),
      .in_tag   (dft_tag),
      .out_valid(cordic_valid),
      .mag      (cordic_mag),
      .angle    (cordic_angle),
      .out_tag  (cordic_tag)
  );

  // Preamble amplitude and phase, and the start of the corrected positions
  // at the NCO output
  logic                   pre_out;
  logic [SRV_ANGLE_W-1:0] phase_diff;
  logic [  SRV_MAG_W-1:0] amp;
  logic                   amp_valid;
  logic                   beta_new;
  logic                   offset_new;
  logic                   sym_start;

  assign pre_out = (state == ST_RUN) && cordic_valid && (cordic_tag == SRV_TAG_PRE);
  assign phase_diff = cordic_angle - fmt_q.phase_ofs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp        <= '0;
      amp_valid  <= 1'b0;
      beta       <= '0;
      beta_new   <= 1'b0;
      offset_new <= 1'b0;
      sym_start  <= 1'b0;
    end else begin
      beta_new   <= pre_out;
      offset_new <= beta_new;
      sym_start  <= offset_new;
      if (taken) begin
        amp       <= '0;
        amp_valid <= 1'b0;
      end else if (pre_out) begin
        amp       <= cordic_mag;
        amp_valid <= 1'b1;
        beta      <= {phase_diff, 2'b00};
      end
    end
  end

  // Symbols, SAM and fields
  logic                     sam_found;
  logic                     sam_missed;
  logic [    SRV_BIT_W-1:0] sam_pos;
  logic                     sam_valid;
  logic [SRV_TRACK_MAX-1:0] track;
  logic                     track_valid;
  logic [SRV_WEDGE_MAX-1:0] wedge;
  logic                     wedge_valid;

  dsg_srv_sym #(
      .CFG(CFG)
  ) u_sym (
      .clk        (clk),
      .rst_n      (rst_n),
      .fmt        (fmt_q),
      .clear      (start_q),
      .start      (sym_start),
      .sample     (dly_sample),
      .pos        (dly_pos),
      .gate       (dly_gate),
      .amp        (amp),
      .sam_found  (sam_found),
      .sam_missed (sam_missed),
      .sam_pos    (sam_pos),
      .sam_valid  (sam_valid),
      .track      (track),
      .track_valid(track_valid),
      .wedge      (wedge),
      .wedge_valid(wedge_valid)
  );

  // Bursts
  logic [SRV_BURSTS-1:0][SRV_MAG_W-1:0] burst;
  logic [SRV_BURSTS-1:0]                burst_valid;
  logic                                 burst_close;
  logic                                 burst_out;

  assign burst_close = win_close && !on_preamble;
  assign burst_out   = (state == ST_RUN) && cordic_valid && (cordic_tag != SRV_TAG_PRE);

  dsg_srv_burst u_burst (
      .clk        (clk),
      .rst_n      (rst_n),
      .fmt        (fmt_q),
      .clear      (start_q),
      .sam_found  (sam_found),
      .sam_pos    (sam_pos),
      .win_first  (burst_first),
      .win_end    (burst_end),
      .win_arm    (burst_arm),
      .win_tag    (burst_tag),
      .win_close  (burst_close),
      .mag_valid  (burst_out),
      .mag        (cordic_mag),
      .mag_tag    (cordic_tag),
      .burst      (burst),
      .burst_valid(burst_valid)
  );

  // Count the clocks until the delay line carries this wedge
  logic [LEAD_W-1:0] lead;
  logic              delayed_live;

  assign delayed_live = (lead == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead <= '0;
    end else if (taken) begin
      lead <= LEAD_CLOCKS;
    end else if (!delayed_live) begin
      lead <= lead - LEAD_W'(1);
    end
  end

  // Gate drop, timed from the delayed fall
  logic              burst_d_closed;
  logic              fell;
  logic              fell_q;
  logic              dropping;
  logic [DROP_W-1:0] drop_count;

  assign fell = (state == ST_RUN) && delayed_live && !dly_gate && !fell_q;
  assign ok_event = cordic_valid && (cordic_tag == SRV_TAG_BURST_D);
  assign missed_event = sam_missed;
  assign drop_event = dropping && (drop_count == DROP_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_d_closed <= 1'b0;
      fell_q         <= 1'b0;
      dropping       <= 1'b0;
      drop_count     <= '0;
    end else if (taken) begin
      burst_d_closed <= 1'b0;
      fell_q         <= 1'b0;
      dropping       <= 1'b0;
      drop_count     <= '0;
    end else begin
      if (burst_close && (burst_tag == SRV_TAG_BURST_D)) begin
        burst_d_closed <= 1'b1;
      end
      if (fell) begin
        fell_q <= 1'b1;
      end
      if (fell && !burst_d_closed) begin
        dropping   <= 1'b1;
        drop_count <= DROP_W'(1);
      end else if (dropping) begin
        drop_count <= drop_count + DROP_W'(1);
      end
    end
  end

  // Result assembly, with no field valid for a refused gate
  dsg_srv_valid_t valid;

  assign valid = refused ? '0 : '{
          burst: burst_valid,
          wedge: wedge_valid,
          track: track_valid,
          sam: sam_valid,
          amp: amp_valid
      };

  dsg_srv_result u_result (
      .clk       (clk),
      .rst_n     (rst_n),
      .end_valid (end_valid),
      .end_status(end_status),
      .valid     (valid),
      .sam_pos   (sam_pos),
      .track     (track),
      .wedge     (wedge),
      .burst     (burst),
      .amp       (amp),
      .reader    (reader),
      .res_busy  (res_busy),
      .res_send  (res_send),
      .res       (res)
  );

  // The front end delivers samples in every clock of a wedge, so the valid
  // bit only feeds a check
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = dfe_valid;
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // Results owed to the crossing
  logic [1:0] owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + 2'((taken || refused) ? 1 : 0) - 2'(res_send ? 1 : 0);
    end
  end

  // Follow the symbol stage's view of the delayed gate
  logic sym_cleared;
  logic sym_phased;
  logic sym_fallen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_cleared <= 1'b0;
      sym_phased  <= 1'b0;
      sym_fallen  <= 1'b0;
    end else if (start_q) begin
      sym_cleared <= 1'b1;
      sym_phased  <= 1'b0;
      sym_fallen  <= 1'b0;
    end else begin
      if (sym_start) begin
        sym_phased <= 1'b1;
      end
      if ((sym_start || sym_phased) && !dly_gate) begin
        sym_fallen <= 1'b1;
      end
    end
  end

  // Assertions
  assert_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= 2'd1);

  assert_send_owed :
  assert property (@(posedge clk) disable iff (!rst_n) res_send |-> (owed == 2'd1));

  assert_idle_settled :
  assert property (@(posedge clk) disable iff (!rst_n) (state == ST_IDLE) |-> (owed == 2'd0));

  assert_one_end :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> !res_pending);

  assert_samples_in_wedge :
  assert property (@(posedge clk) disable iff (!rst_n)
    (taken || (srv_hold && srv_gate_reg)) |-> $past(
      dfe_valid
  ));

  assert_hold_taken :
  assert property (@(posedge clk) disable iff (!rst_n) srv_hold |-> (state != ST_IDLE));

  assert_hold_not_refused :
  assert property (@(posedge clk) disable iff (!rst_n) refused |=> !srv_hold);

  assert_format_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == ST_RUN) |-> (fmt == fmt_q) && (step == $past(
      step
  )));

  assert_idle_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) srv_hold |-> !srv_idle);

  assert_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n) srv_idle == ((state == ST_IDLE) && !srv_gate_reg));

  assert_idle_after_gate :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && !host_in_reset
  ) |-> (srv_idle == ((state == ST_IDLE) && !$past(
      srv_gate
  ))));

  // Check that the delayed gate is low from a reset to the first clear and
  // from its fall in the symbol path to the next clear. The symbol stage
  // reads phased and fallen only with the gate high and relies on this.
  assert_sym_gate_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    !start_q && (!sym_cleared || sym_fallen) |-> !dly_gate);

  assert_gate_held_in_host_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      host_in_reset
  ) |-> srv_gate_reg && gate_q);
`endif

endmodule
