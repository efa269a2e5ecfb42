// Proof harness for the equalizer tap accumulators

module eq_taps_formal
  import dsg_pkg::*;
#(
`ifdef EQ_LARGE
    parameter dsg_cfg_t CFG = DSG_LARGE
`elsif EQ_TWO_READER
    parameter dsg_cfg_t CFG = '{
        lanes: 2,
        taps: 6,
        lms: LMS_FULL,
        engines: 2,
        slots: 2,
        results: 2,
        readers: 2
    }
`elsif EQ_FULL_LMS
    parameter dsg_cfg_t CFG = '{
        lanes: 2,
        taps: 6,
        lms: LMS_FULL,
        engines: 2,
        slots: 2,
        results: 2,
        readers: 1
    }
`else
    parameter dsg_cfg_t CFG = DSG_SMALL
`endif
) (
    input logic                                     clk,
    input logic                                     reset_in,
    input dsg_set_t                                 set,
    input logic                                     set_load,
    input dsg_loop_ctl_t                            loop_ctl,
    input logic                                     fallback_start,
    input logic                                     fallback,
    input logic                                     ta_active,
    input logic                                     srv_hold,
    input logic                                     dfe_valid,
    input logic          [CFG.lanes-1:0][SMP_W-1:0] dfe_sample,
    input logic          [CFG.lanes-1:0]            dfe_erasure,
    input logic          [CFG.lanes-1:0][SMP_W-1:0] sec_sample,
    input logic          [CFG.lanes-1:0]            sec_erasure,
    input logic                                     ta_erase,
    input logic                                     read_gate,
    input logic          [CFG.lanes-1:0]            ref_valid,
    input logic          [CFG.lanes-1:0][ EQ_W-1:0] ref_level,
    input logic                                     ref_preamble
);

  localparam int unsigned TAPS = CFG.taps;
  localparam int unsigned ACC_W = TAP_W + 14;
  localparam int unsigned WIDE_W = ACC_W + 8;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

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
      .clk           (clk),
      .rst_n         (rst_n),
      .set           (set),
      .set_load      (set_load),
      .loop_ctl      (loop_ctl),
      .fallback_start(fallback_start),
      .fallback      (fallback),
      .ta_active     (ta_active),
      .srv_hold      (srv_hold),
      .dfe_valid     (dfe_valid),
      .dfe_sample    (dfe_sample),
      .dfe_erasure   (dfe_erasure),
      .sec_sample    (sec_sample),
      .sec_erasure   (sec_erasure),
      .ta_erase      (ta_erase),
      .read_gate     (read_gate),
      .ref_valid     (ref_valid),
      .ref_level     (ref_level),
      .ref_preamble  (ref_preamble),
      .eq_valid      (eq_valid),
      .eq_sample     (eq_sample),
      .eq_level      (eq_level),
      .eq_err        (eq_err),
      .eq_erasure    (eq_erasure)
  );

  // Primary taps, read from the accumulator stage
  logic             primary_adapting;
  acc_t  [TAPS-1:0] primary_acc;
  wide_t [TAPS-1:0] primary_change;

  assign primary_adapting = dut.u_primary_taps.lms_live_4 && !dut.flush && !srv_hold;

  always_comb begin
    for (int i = 0; i < TAPS; i++) begin
      primary_acc[i] = dut.u_primary_taps.acc[i];
      primary_change[i] = -WIDE_W'($signed(dut.u_primary_taps.update[i])) -
          WIDE_W'($signed(dut.u_primary_taps.leak[i]));
    end
  end

  eq_taps_check #(
      .TAPS     (TAPS),
      .ACC_W    (ACC_W),
      .WIDE_W   (WIDE_W),
      .CONSTRAIN(1'b1)
  ) u_primary_check (
      .clk     (clk),
      .rst_n   (rst_n),
      .adapting(primary_adapting),
      .acc     (primary_acc),
      .change  (primary_change)
  );

  // Secondary taps, every one of them adapting
  if (CFG.readers > 1) begin : g_secondary
    logic             secondary_adapting;
    acc_t  [TAPS-1:0] secondary_acc;
    wide_t [TAPS-1:0] secondary_change;

    assign secondary_adapting = dut.g_secondary.u_secondary_taps.lms_live_4 && !dut.flush &&
        !srv_hold;

    always_comb begin
      for (int i = 0; i < TAPS; i++) begin
        secondary_acc[i] = dut.g_secondary.u_secondary_taps.acc[i];
        secondary_change[i] = -WIDE_W'($signed(dut.g_secondary.u_secondary_taps.update[i])) -
            WIDE_W'($signed(dut.g_secondary.u_secondary_taps.leak[i]));
      end
    end

    eq_taps_check #(
        .TAPS     (TAPS),
        .ACC_W    (ACC_W),
        .WIDE_W   (WIDE_W),
        .CONSTRAIN(1'b0)
    ) u_secondary_check (
        .clk     (clk),
        .rst_n   (rst_n),
        .adapting(secondary_adapting),
        .acc     (secondary_acc),
        .change  (secondary_change)
    );
  end

endmodule

// Saturation check of one reader's taps
module eq_taps_check #(
    parameter int unsigned TAPS = 8,
    parameter int unsigned ACC_W = 24,
    parameter int unsigned WIDE_W = 32,
    parameter bit CONSTRAIN = 1'b1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               adapting,
    input logic signed [TAPS-1:0][ ACC_W-1:0] acc,
    input logic signed [TAPS-1:0][WIDE_W-1:0] change
);

  localparam int unsigned CENTER = (TAPS - 1) / 2;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t ACC_MAX = (WIDE_W'(1) <<< (ACC_W - 1)) - 1;
  localparam wide_t ACC_MIN = -(WIDE_W'(1) <<< (ACC_W - 1));

  // Mark the taps that adapt
  logic [TAPS-1:0] held;
  logic [TAPS-1:0] applying;
  logic [TAPS-1:0] change_up;
  logic [TAPS-1:0] change_down;

  always_comb begin
    for (int i = 0; i < TAPS; i++) begin
      held[i] = CONSTRAIN && (i + 1 >= CENTER) && (i <= CENTER + 1);
      applying[i] = adapting && !held[i];
      change_up[i] = $signed(change[i]) > 0;
      change_down[i] = $signed(change[i]) < 0;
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
      target_q[i] <= wide_t'($signed(acc[i])) + $signed(change[i]);
    end
  end

`ifdef EQ_COVER
  // Reach both limits and an update between them
  always_comb begin
    if (rst_n && run_q) begin
      cover (applied_q[0] && (target_q[0] > ACC_MAX));
      cover (applied_q[TAPS-1] && (target_q[TAPS-1] < ACC_MIN));
      cover (applied_q[0] && rising_q[0] && (target_q[0] <= ACC_MAX));
    end
  end
`endif

  // Each adapted tap takes the exact sum or the limit on its side, and a
  // held tap does not adapt
  always_comb begin
    if (rst_n && run_q) begin
      for (int i = 0; i < TAPS; i++) begin
        assert (!(applied_q[i] && ((rising_q[i] && ($signed(
            acc[i]
        ) < $signed(
            acc_q[i]
        ))) || (falling_q[i] && ($signed(
            acc[i]
        ) > $signed(
            acc_q[i]
        ))))));
        if (applied_q[i]) begin
          if (target_q[i] > ACC_MAX) begin
            assert (wide_t'($signed(acc[i])) == ACC_MAX);
          end else if (target_q[i] < ACC_MIN) begin
            assert (wide_t'($signed(acc[i])) == ACC_MIN);
          end else begin
            assert (wide_t'($signed(acc[i])) == target_q[i]);
          end
        end
        if (adapting_q && held[i]) begin
          assert (acc[i] == acc_q[i]);
        end
      end
    end
  end

endmodule
