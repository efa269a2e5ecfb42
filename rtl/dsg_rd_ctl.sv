// Reader roles, fallback and reader status

// Assertions are disabled by the reset, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_rd_ctl
  import dsg_pkg::*;
  import dsg_agc_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  dsg_set_t                        set,
    input  logic                            set_load,
    input  dsg_loop_ctl_t                   loop_ctl,
    input  dsg_corr_t     [CFG.readers-1:0] corr,
    input  logic          [CFG.readers-1:0] ta_active_rd,
    input  logic          [CFG.readers-1:0] ta_erase_rd,
    output logic                            fallback_start,
    output logic                            fallback,
    output logic                            ta_active,
    output logic                            ta_erase,
    output dsg_rd_info_t                    rd_info
);

  localparam int unsigned READERS = CFG.readers;
  localparam int unsigned AMP_MAX = 2 ** AMP_W - 1;

  // Roles of the active set
  logic primary;
  logic two_reader;

  assign primary    = (READERS > 1) ? set.zone.primary : 1'b0;
  assign two_reader = (READERS > 1) && set.zone.two_reader;

  // Follow the loop gate
  logic gate_q;
  logic gate_rise;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q <= 1'b0;
    end else begin
      gate_q <= loop_ctl.gate;
    end
  end

  assign gate_rise = loop_ctl.gate && !gate_q;

  // Register the correlator legs of each reader
  legs_t [READERS-1:0] legs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      legs <= '0;
    end else begin
      for (int reader = 0; reader < READERS; reader++) begin
        legs[reader] <= tone_legs(corr[reader].in_phase, corr[reader].quadrature);
      end
    end
  end

  // Form the tone amplitudes from the legs of the clock before
  // The blend is compared with the longer leg through its two small terms and
  // both candidates are saturated beside the adder, because a close in the
  // start clock registers this amplitude without a stage of its own.
  logic [READERS-1:0][AMP_W-1:0] amp_now;

  always_comb begin
    for (int reader = 0; reader < READERS; reader++) begin
      // verilator lint_off UNUSEDSIGNAL
      logic [ MAG_W-1:0] blend;
      // verilator lint_on UNUSEDSIGNAL
      logic [CORR_W-1:0] longer;
      logic [ AMP_W-1:0] blend_amp;
      logic [ AMP_W-1:0] longer_amp;
      longer = legs[reader].longer;
      blend = MAG_W'(longer) - MAG_W'(longer >> 3) + MAG_W'(legs[reader].shorter >> 1);
      blend_amp = (blend[MAG_W-1:AMP_W+1] != '0) ? AMP_W'(AMP_MAX) : blend[AMP_W:1];
      longer_amp = (longer[CORR_W-1:AMP_W+1] != '0) ? AMP_W'(AMP_MAX) : longer[AMP_W:1];
      if ((legs[reader].shorter >> 1) > (longer >> 3)) begin
        amp_now[reader] = blend_amp;
      end else begin
        amp_now[reader] = longer_amp;
      end
    end
  end

  generate
    if (READERS > 1) begin : g_two
      logic secondary;
      logic sec_tone_q;
      logic sec_ta_seen;

      assign secondary = !primary;

      // Remember the secondary's tone and asperity since the gate rose
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sec_tone_q  <= 1'b0;
          sec_ta_seen <= 1'b0;
        end else begin
          sec_tone_q  <= corr[secondary].tone;
          sec_ta_seen <= loop_ctl.gate && (sec_ta_seen || ta_active_rd[secondary]);
        end
      end

      // Fall back at the start when the secondary is unusable
      assign fallback_start = two_reader && loop_ctl.start
          && (!sec_tone_q || ta_active_rd[secondary] || sec_ta_seen);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fallback <= 1'b0;
        end else if (!loop_ctl.gate || set_load) begin
          fallback <= 1'b0;
        end else if (fallback_start) begin
          fallback <= 1'b1;
        end
      end

      // Join the asperity flags, the secondary only while it is combined
      logic sec_joined;

      assign sec_joined = two_reader && !fallback;
      assign ta_active  = ta_active_rd[primary] || (sec_joined && ta_active_rd[secondary]);
      assign ta_erase   = ta_erase_rd[primary] || (sec_joined && ta_erase_rd[secondary]);
    end else begin : g_one
      assign fallback_start = 1'b0;
      assign fallback       = 1'b0;
      assign ta_active      = ta_active_rd[0];
      assign ta_erase       = ta_erase_rd[0];
    end
  endgenerate

  // Sector status, cleared at the gate rise and taken at the start
  logic [MAX_READERS-1:0][AMP_W-1:0] amp;
  logic                              fell_back;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp       <= '0;
      fell_back <= 1'b0;
    end else if (gate_rise) begin
      amp       <= '0;
      fell_back <= 1'b0;
    end else if (loop_ctl.start) begin
      for (int reader = 0; reader < READERS; reader++) begin
        amp[reader] <= amp_now[reader];
      end
      fell_back <= fallback_start;
    end
  end

  // Pass the start clock's values through, since a close can end that clock
  always_comb begin
    rd_info            = '0;
    rd_info.two_reader = two_reader;
    rd_info.primary    = primary;
    rd_info.fallback   = loop_ctl.start ? fallback_start : fell_back;
    rd_info.amp0       = amp[0];
    rd_info.amp1       = amp[1];
    if (loop_ctl.start) begin
      rd_info.amp0 = amp_now[0];
      if (READERS > 1) begin
        rd_info.amp1 = amp_now[READERS-1];
      end
    end
  end

  // Correlator fields that only the primary's loops read
  // verilator lint_off UNUSEDSIGNAL
  logic unused_corr;
  assign unused_corr = ^{corr, set_load};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // Roles move only with a set load
  role_with_set_load :
  assert property (@(posedge clk) disable iff (!rst_n) !set_load |-> $stable(
      primary
  ) && $stable(
      two_reader
  ));

  fallback_only_two_reader :
  assert property (@(posedge clk) disable iff (!rst_n) fallback |-> two_reader && gate_q);

  fallback_set_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(fallback) |-> $past(fallback_start));

  fallback_start_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) fallback_start |-> loop_ctl.start);

  primary_asperity_joined :
  assert property (@(posedge clk) disable iff (!rst_n) ta_active_rd[primary] |-> ta_active);

  status_stable_in_sector :
  assert property (@(posedge clk) disable iff (!rst_n) loop_ctl.gate && !loop_ctl.start && $past(
      loop_ctl.gate && gate_q
  ) |-> $stable(
      rd_info
  ));

  // Amplitude as min(M >> 1, 255) of the gain step's magnitude estimate
  generate
    for (genvar reader = 0; reader < READERS; reader++) begin : g_amp_check
      // verilator lint_off UNUSEDSIGNAL
      logic [MAG_W-1:0] tone_mag;
      // verilator lint_on UNUSEDSIGNAL
      logic [AMP_W-1:0] amp_ref;
      assign tone_mag = tone_magnitude(legs[reader]);
      assign amp_ref = (tone_mag[MAG_W-1:1] > (MAG_W - 1)'(AMP_MAX)) ? AMP_W'(AMP_MAX)
                                                                     : tone_mag[AMP_W:1];
      amplitude_from_magnitude :
      assert property (@(posedge clk) disable iff (!rst_n) amp_now[reader] == amp_ref);
    end
  endgenerate

  amplitude_zero_before_start :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      gate_rise
  ) |-> (amp == '0) && !fell_back);
`endif

endmodule
// verilator lint_on SYNCASYNCNET
