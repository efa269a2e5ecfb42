// Preamble tone correlator

// Assertions are disabled by the reset, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_tone_corr
  import dsg_pkg::*;
  import dsg_agc_pkg::magnitude;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 adc_valid,
    input  logic      [CFG.lanes-1:0][ADC_W-1:0] adc_sample,
    output dsg_corr_t                            corr
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned WINDOW = 32 / LANES;
  localparam int unsigned PART_W = 10;
  localparam int unsigned SUM_W = 14;
  localparam int unsigned CORR_W = 16;
  localparam int unsigned TONE_FLOOR = 64;
  localparam int unsigned WINDOW_LOG = $clog2(WINDOW);
  localparam int unsigned DEV_W = SUM_W + 4;
  localparam int unsigned GUARD_LANES = 4;
  localparam int unsigned GUARD_W = ADC_W + 2;

  // Port register
  logic [LANES-1:0][ADC_W-1:0] port_sample;
  logic                        port_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_sample <= '0;
      port_valid  <= 1'b0;
    end else begin
      port_sample <= adc_sample;
      port_valid  <= adc_valid;
    end
  end

  // Partial sums of one clock
  logic signed [ PART_W-1:0] part_in_phase;
  logic signed [ PART_W-1:0] part_quadrature;
  logic        [ PART_W-1:0] part_abs;
  logic        [GUARD_W-1:0] part_guard;

  always_comb begin
    part_in_phase   = '0;
    part_quadrature = '0;
    part_abs        = '0;
    part_guard      = '0;
    for (int l = 0; l < LANES; l++) begin
      logic signed [PART_W-1:0] x;
      x = PART_W'($signed(port_sample[l]));
      case (l % 4)
        0: part_in_phase = part_in_phase + x;
        1: part_quadrature = part_quadrature - x;
        2: part_in_phase = part_in_phase - x;
        default: part_quadrature = part_quadrature + x;
      endcase
      part_abs = part_abs + (x < 0 ? PART_W'(-x) : PART_W'(x));
      if (l + GUARD_LANES >= LANES) part_guard = part_guard + GUARD_W'(x < 0 ? -x : x);
    end
  end

  // Window history, one clock deeper for the guard samples
  logic signed [WINDOW-1:0][ PART_W-1:0] hist_in_phase;
  logic signed [WINDOW-1:0][ PART_W-1:0] hist_quadrature;
  logic        [WINDOW-1:0][ PART_W-1:0] hist_abs;
  logic        [WINDOW-1:0]              hist_valid;
  logic        [  WINDOW:0][GUARD_W-1:0] hist_guard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_in_phase   <= '0;
      hist_quadrature <= '0;
      hist_abs        <= '0;
      hist_valid      <= '0;
      hist_guard      <= '0;
    end else begin
      hist_in_phase[0]   <= part_in_phase;
      hist_quadrature[0] <= part_quadrature;
      hist_abs[0]        <= part_abs;
      hist_valid[0]      <= port_valid;
      hist_guard[0]      <= part_guard;
      for (int w = 1; w < WINDOW; w++) begin
        hist_in_phase[w]   <= hist_in_phase[w-1];
        hist_quadrature[w] <= hist_quadrature[w-1];
        hist_abs[w]        <= hist_abs[w-1];
        hist_valid[w]      <= hist_valid[w-1];
        hist_guard[w]      <= hist_guard[w-1];
      end
      hist_guard[WINDOW] <= hist_guard[WINDOW-1];
    end
  end

  // Window sums, the oldest partial and the guard before it
  logic signed [  SUM_W-1:0] win_in_phase;
  logic signed [  SUM_W-1:0] win_quadrature;
  logic        [  SUM_W-1:0] win_abs;
  logic        [  SUM_W-1:0] win_abs3;
  logic                      win_valid;
  logic signed [ PART_W-1:0] old_in_phase;
  logic signed [ PART_W-1:0] old_quadrature;
  logic        [GUARD_W-1:0] old_guard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_in_phase   <= '0;
      win_quadrature <= '0;
      win_abs        <= '0;
      win_abs3       <= '0;
      win_valid      <= 1'b0;
      old_in_phase   <= '0;
      old_quadrature <= '0;
      old_guard      <= '0;
    end else begin
      logic signed [SUM_W-1:0] sum_i;
      logic signed [SUM_W-1:0] sum_q;
      logic        [SUM_W-1:0] sum_a;
      logic        [SUM_W-1:0] sum_a3;
      sum_i  = '0;
      sum_q  = '0;
      sum_a  = '0;
      sum_a3 = '0;
      for (int w = 0; w < WINDOW; w++) begin
        sum_i  = sum_i + SUM_W'($signed(hist_in_phase[w]));
        sum_q  = sum_q + SUM_W'($signed(hist_quadrature[w]));
        sum_a  = sum_a + SUM_W'(hist_abs[w]);
        sum_a3 = sum_a3 + SUM_W'(hist_abs[w]) + SUM_W'({hist_abs[w], 1'b0});
      end
      win_in_phase   <= sum_i;
      win_quadrature <= sum_q;
      win_abs        <= sum_a;
      win_abs3       <= sum_a3;
      win_valid      <= &hist_valid;
      old_in_phase   <= hist_in_phase[WINDOW-1];
      old_quadrature <= hist_quadrature[WINDOW-1];
      old_guard      <= hist_guard[WINDOW];
    end
  end

  // Test the oldest clock of the window and the samples before it
  // After an erased gap the tone test passes with one clock of tone, so the start also
  // asks that the oldest partial lie near the window's mean vector before it measures.
  // That test misses a preamble that begins in a later lane of the oldest clock, so the
  // four samples before the window must also carry 3/8 of the window's mean magnitude.
  logic signed [DEV_W-1:0] dev_in_phase;
  logic signed [DEV_W-1:0] dev_quadrature;
  logic        [DEV_W-1:0] deviation;
  logic                    window_whole;

  always_comb begin
    dev_in_phase = (DEV_W'(old_in_phase) <<< WINDOW_LOG) - DEV_W'(win_in_phase);
    dev_quadrature = (DEV_W'(old_quadrature) <<< WINDOW_LOG) - DEV_W'(win_quadrature);
    deviation = (dev_in_phase < 0 ? -dev_in_phase : dev_in_phase)
        + (dev_quadrature < 0 ? -dev_quadrature : dev_quadrature);
    window_whole = ({deviation, 1'b0} <= (DEV_W + 1)'(win_abs)) && ({old_guard, 6'b0} >= win_abs3);
  end

  // Tone test and result register
  logic [SUM_W+3:0] tone_energy;

  assign tone_energy = ((SUM_W + 4)'(magnitude(
      CORR_W'(win_in_phase)
  )) + (SUM_W + 4)'(magnitude(
      CORR_W'(win_quadrature)
  ))) << 2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr <= '0;
    end else begin
      corr.valid <= win_valid;
      corr.whole <= win_valid && window_whole;
      corr.tone       <= win_valid && (win_abs >= SUM_W'(TONE_FLOOR))
                         && (tone_energy >= (SUM_W + 4)'(win_abs3));
      corr.in_phase <= CORR_W'(win_in_phase);
      corr.quadrature <= CORR_W'(win_quadrature);
    end
  end

`ifndef SYNTHESIS
  a_whole_valid :
  assert property (@(posedge clk) disable iff (!rst_n) corr.whole |-> corr.valid)
  else $error("whole window without a valid window");

  a_tone_valid :
  assert property (@(posedge clk) disable iff (!rst_n) corr.tone |-> corr.valid)
  else $error("tone without a valid window");

  a_whole_guard :
  assert property (@(posedge clk) disable iff (!rst_n) corr.whole && corr.tone |-> |$past(
      old_guard
  ))
  else $error("whole tone window after silent guard samples");

  a_window_valid :
  assert property (@(posedge clk) disable iff (!rst_n) corr.valid |-> $past(&hist_valid, 2))
  else $error("valid window with a missing clock");
`endif

endmodule
// verilator lint_on SYNCASYNCNET
