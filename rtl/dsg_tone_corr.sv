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
  localparam int unsigned NEWEST = WINDOW / 2;
  localparam int unsigned PART_W = 10;
  localparam int unsigned SUM_W = 14;
  localparam int unsigned CORR_W = 16;
  localparam int unsigned TONE_FLOOR = 64;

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
  logic signed [PART_W-1:0] part_in_phase;
  logic signed [PART_W-1:0] part_quadrature;
  logic        [PART_W-1:0] part_abs;

  always_comb begin
    part_in_phase   = '0;
    part_quadrature = '0;
    part_abs        = '0;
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
    end
  end

  // Window history
  logic signed [WINDOW-1:0][PART_W-1:0] hist_in_phase;
  logic signed [WINDOW-1:0][PART_W-1:0] hist_quadrature;
  logic        [WINDOW-1:0][PART_W-1:0] hist_abs;
  logic        [WINDOW-1:0]             hist_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_in_phase   <= '0;
      hist_quadrature <= '0;
      hist_abs        <= '0;
      hist_valid      <= '0;
    end else begin
      hist_in_phase[0]   <= part_in_phase;
      hist_quadrature[0] <= part_quadrature;
      hist_abs[0]        <= part_abs;
      hist_valid[0]      <= port_valid;
      for (int w = 1; w < WINDOW; w++) begin
        hist_in_phase[w]   <= hist_in_phase[w-1];
        hist_quadrature[w] <= hist_quadrature[w-1];
        hist_abs[w]        <= hist_abs[w-1];
        hist_valid[w]      <= hist_valid[w-1];
      end
    end
  end

  // Window sums, and the sums of its newest half
  logic signed [SUM_W-1:0] win_in_phase;
  logic signed [SUM_W-1:0] win_quadrature;
  logic        [SUM_W-1:0] win_abs;
  logic        [SUM_W-1:0] win_abs3;
  logic                    win_valid;
  logic signed [SUM_W-1:0] new_in_phase;
  logic signed [SUM_W-1:0] new_quadrature;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_in_phase   <= '0;
      win_quadrature <= '0;
      win_abs        <= '0;
      win_abs3       <= '0;
      win_valid      <= 1'b0;
      new_in_phase   <= '0;
      new_quadrature <= '0;
    end else begin
      logic signed [SUM_W-1:0] sum_i;
      logic signed [SUM_W-1:0] sum_q;
      logic        [SUM_W-1:0] sum_a;
      logic        [SUM_W-1:0] sum_a3;
      logic signed [SUM_W-1:0] half_i;
      logic signed [SUM_W-1:0] half_q;
      sum_i  = '0;
      sum_q  = '0;
      sum_a  = '0;
      sum_a3 = '0;
      half_i = '0;
      half_q = '0;
      for (int w = 0; w < WINDOW; w++) begin
        sum_i  = sum_i + SUM_W'($signed(hist_in_phase[w]));
        sum_q  = sum_q + SUM_W'($signed(hist_quadrature[w]));
        sum_a  = sum_a + SUM_W'(hist_abs[w]);
        sum_a3 = sum_a3 + SUM_W'(hist_abs[w]) + SUM_W'({hist_abs[w], 1'b0});
        if (w < NEWEST) begin
          half_i = half_i + SUM_W'($signed(hist_in_phase[w]));
          half_q = half_q + SUM_W'($signed(hist_quadrature[w]));
        end
      end
      win_in_phase   <= sum_i;
      win_quadrature <= sum_q;
      win_abs        <= sum_a;
      win_abs3       <= sum_a3;
      win_valid      <= &hist_valid;
      new_in_phase   <= half_i;
      new_quadrature <= half_q;
    end
  end

  // Tone test and result register
  // The measurement takes the newest half of the window only. The tone test can pass
  // with a single clock of tone after an erased gap, and once it has held for W/2 + 1
  // clocks the newest half lies in the preamble whatever came before it.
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
      corr.tone       <= win_valid && (win_abs >= SUM_W'(TONE_FLOOR))
                         && (tone_energy >= (SUM_W + 4)'(win_abs3));
      corr.in_phase <= CORR_W'($signed({new_in_phase, 1'b0}));
      corr.quadrature <= CORR_W'($signed({new_quadrature, 1'b0}));
    end
  end

`ifndef SYNTHESIS
  a_tone_valid :
  assert property (@(posedge clk) disable iff (!rst_n) corr.tone |-> corr.valid)
  else $error("tone without a valid window");

  a_window_valid :
  assert property (@(posedge clk) disable iff (!rst_n) corr.valid |-> $past(&hist_valid, 2))
  else $error("valid window with a missing clock");
`endif

endmodule
// verilator lint_on SYNCASYNCNET
