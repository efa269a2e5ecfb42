// Proof harness for the equalizer tap accumulators

module eq_taps_formal
  import dsg_pkg::*;
#(
`ifdef EQ_LARGE
    parameter dsg_cfg_t CFG = DSG_LARGE
`elsif EQ_FULL_LMS
    parameter dsg_cfg_t CFG = '{lanes: 2, taps: 6, lms: LMS_FULL, engines: 2, slots: 2, results: 2}
`else
    parameter dsg_cfg_t CFG = DSG_SMALL
`endif
) (
    input logic                                     clk,
    input logic                                     reset_in,
    input dsg_set_t                                 set,
    input logic                                     set_load,
    input dsg_loop_ctl_t                            loop_ctl,
    input logic                                     ta_active,
    input logic                                     srv_hold,
    input logic                                     dfe_valid,
    input logic          [CFG.lanes-1:0][SMP_W-1:0] dfe_sample,
    input logic          [CFG.lanes-1:0]            dfe_erasure,
    input logic                                     ta_erase,
    input logic                                     read_gate,
    input logic          [CFG.lanes-1:0]            ref_valid,
    input logic          [CFG.lanes-1:0][ EQ_W-1:0] ref_level,
    input logic                                     ref_preamble
);

  localparam int unsigned TAPS = CFG.taps;
  localparam int unsigned CENTER = (TAPS - 1) / 2;
  localparam int unsigned ACC_W = TAP_W + 14;
  localparam int unsigned WIDE_W = ACC_W + 8;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam logic signed [WIDE_W-1:0] ACC_MAX = (WIDE_W'(1) <<< (ACC_W - 1)) - 1;
  localparam logic signed [WIDE_W-1:0] ACC_MIN = -(WIDE_W'(1) <<< (ACC_W - 1));

  // Hold reset in the first clock, leave it free afterwards
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started && !reset_in;

  logic                            eq_valid;
  logic [CFG.lanes-1:0][ EQ_W-1:0] eq_sample;
  logic [CFG.lanes-1:0][ EQ_W-1:0] eq_level;
  logic [CFG.lanes-1:0][ERR_W-1:0] eq_err;
  logic [CFG.lanes-1:0]            eq_erasure;

  dsg_eq #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .set         (set),
      .set_load    (set_load),
      .loop_ctl    (loop_ctl),
      .ta_active   (ta_active),
      .srv_hold    (srv_hold),
      .dfe_valid   (dfe_valid),
      .dfe_sample  (dfe_sample),
      .dfe_erasure (dfe_erasure),
      .ta_erase    (ta_erase),
      .read_gate   (read_gate),
      .ref_valid   (ref_valid),
      .ref_level   (ref_level),
      .ref_preamble(ref_preamble),
      .eq_valid    (eq_valid),
      .eq_sample   (eq_sample),
      .eq_level    (eq_level),
      .eq_err      (eq_err),
      .eq_erasure  (eq_erasure)
  );

  // Tap update of this clock, read from the accumulator stage
  logic             adapting;
  logic  [TAPS-1:0] applying;
  logic  [TAPS-1:0] held;
  acc_t  [TAPS-1:0] acc;
  wide_t [TAPS-1:0] change;
  logic  [TAPS-1:0] change_up;
  logic  [TAPS-1:0] change_down;

  assign adapting = dut.lms_live_4 && !dut.flush && !srv_hold;

  always_comb begin
    for (int i = 0; i < TAPS; i++) begin
      acc[i] = dut.acc[i];
      change[i] = -WIDE_W'($signed(dut.update[i])) - WIDE_W'($signed(dut.leak[i]));
      held[i] = (i + 1 >= CENTER) && (i <= CENTER + 1);
      applying[i] = adapting && !held[i];
      change_up[i] = change[i] > 0;
      change_down[i] = change[i] < 0;
    end
  end

  // Sample the previous clock
  logic             run_q = 1'b0;
  logic             adapting_q;
  logic  [TAPS-1:0] applied_q;
  logic  [TAPS-1:0] rising_q;
  logic  [TAPS-1:0] falling_q;
  acc_t  [TAPS-1:0] acc_q;
  wide_t [TAPS-1:0] target_q;

  always_ff @(posedge clk) begin
    run_q      <= rst_n;
    adapting_q <= adapting;
    applied_q  <= applying;
    rising_q   <= change_up;
    falling_q  <= change_down;
    acc_q      <= acc;
    for (int i = 0; i < TAPS; i++) begin
      target_q[i] <= wide_t'(acc[i]) + change[i];
    end
  end

  // Each adapted tap takes the exact sum or the limit on its side, and the
  // center group does not adapt
  always_comb begin
    if (rst_n && run_q) begin
      for (int i = 0; i < TAPS; i++) begin
        assert (!(applied_q[i] && ((rising_q[i] && (acc[i] < acc_q[i])) ||
            (falling_q[i] && (acc[i] > acc_q[i])))));
        if (applied_q[i]) begin
          if (target_q[i] > ACC_MAX) begin
            assert (wide_t'(acc[i]) == ACC_MAX);
          end else if (target_q[i] < ACC_MIN) begin
            assert (wide_t'(acc[i]) == ACC_MIN);
          end else begin
            assert (wide_t'(acc[i]) == target_q[i]);
          end
        end
        if (adapting_q && held[i]) begin
          assert (acc[i] == acc_q[i]);
        end
      end
    end
  end

endmodule
