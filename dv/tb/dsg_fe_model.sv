// Front-end model

module dsg_fe_model
  import dsg_pkg::*;
#(
    parameter int unsigned LANES      = 8,
    parameter int unsigned WAVE_WORDS = 1 << 24,
    parameter int unsigned NOISE_SEED = 32'h1234_5678
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  int                            phase_offset,
    input  logic [PHASE_W-1:0]            fe_phase,
    input  logic [ GAIN_W-1:0]            fe_gain,
    input  logic [ POLE_W-1:0]            fe_pole,
    output logic                          adc_valid,
    output logic [  LANES-1:0][ADC_W-1:0] adc_sample,
    output logic                          playing,
    output int                            word
);

  localparam int OVERSAMPLE = 128;
  localparam int HP_FRAC = 16;
  localparam int GAIN_SHIFT = 25;
  localparam int WAVE_INDEX_W = $clog2(WAVE_WORDS);
  localparam longint ADC_MIN = -32;
  localparam longint ADC_MAX = 31;

  // round(32768 * 2 ** (f / 32)) for f = 0..31
  localparam int GAIN_MANTISSA[32] = '{
      32768,
      33486,
      34219,
      34968,
      35734,
      36516,
      37316,
      38133,
      38968,
      39821,
      40693,
      41584,
      42495,
      43425,
      44376,
      45348,
      46341,
      47356,
      48393,
      49452,
      50535,
      51642,
      52773,
      53928,
      55109,
      56316,
      57549,
      58809,
      60097,
      61413,
      62757,
      64132
  };

  int                   wave                     [WAVE_WORDS];
  int                   wave_words;
  longint               phase;
  logic   [PHASE_W-1:0] previous;
  longint               base;
  int                   loads = 0;
  int                   noise_amp = 0;
  logic   [       31:0] noise_state = NOISE_SEED;

  // Load the waveform, one word a line in two's-complement hex
  function automatic void load(input string path, input int words);
    if (words > WAVE_WORDS)
      $fatal(1, "fe_model: waveform of %0d words exceeds %0d", words, WAVE_WORDS);
    $readmemh(path, wave, 0, words - 1);
    wave_words = words;
    loads++;
    $display("fe_model: loaded %0d waveform words from %s", words, path);
  endfunction

  function automatic longint phase_step(input logic [PHASE_W-1:0] code,
                                        input logic [PHASE_W-1:0] prev);
    logic signed [PHASE_W-1:0] delta;
    delta = code - prev;
    return longint'(delta);
  endfunction

  function automatic longint gain_factor(input logic [GAIN_W-1:0] code);
    return longint'(GAIN_MANTISSA[code[4:0]]) <<< code[7:5];
  endfunction

  // Draw uniform noise in -amp..amp from a xorshift register, the same in every simulator
  function automatic longint noise(input int amp);
    logic [31:0] state;
    state = noise_state;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    noise_state = state;
    return longint'(state) % longint'(2 * amp + 1) - longint'(amp);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    longint phase_now;
    longint base_now;
    longint first;
    longint x;
    longint y;
    longint v;
    longint q;
    int     word_now;
    if (!rst_n) begin
      playing    <= 1'b0;
      adc_valid  <= 1'b0;
      adc_sample <= '0;
      word       <= 0;
      phase      <= 0;
      previous   <= '0;
      base       <= 0;
    end else if (start || playing) begin
      // Accumulate the phase the short way round
      if (start) begin
        phase_now = longint'(phase_offset) + longint'(fe_phase);
        base_now  = 0;
        word_now  = 0;
      end else begin
        phase_now = phase + phase_step(fe_phase, previous);
        base_now  = base;
        word_now  = word;
      end
      first = longint'(OVERSAMPLE) * longint'(word_now) * longint'(LANES) + phase_now;
      phase    <= phase_now;
      previous <= fe_phase;

      if (first < 0 || first + longint'(OVERSAMPLE) * (longint'(LANES) - 1) >= longint'(wave_words))
      begin
        // Stop for good outside the waveform
        playing    <= 1'b0;
        adc_valid  <= 1'b0;
        adc_sample <= '0;
      end else begin
        // Sample, highpass, gain, quantize
        for (int lane = 0; lane < LANES; lane++) begin
          x = longint'(wave[WAVE_INDEX_W'(first+longint'(OVERSAMPLE*lane))]);
          y = x - (base_now >>> HP_FRAC);
          base_now = base_now + (y <<< fe_pole);
          v = y * gain_factor(fe_gain);
          q = (v + (longint'(1) <<< (GAIN_SHIFT - 1))) >>> GAIN_SHIFT;
          if (noise_amp > 0) q = q + noise(noise_amp);
          if (q < ADC_MIN) q = ADC_MIN;
          if (q > ADC_MAX) q = ADC_MAX;
          adc_sample[lane] <= q[ADC_W-1:0];
        end
        base      <= base_now;
        playing   <= 1'b1;
        adc_valid <= 1'b1;
        word      <= word_now + 1;
      end
    end else begin
      adc_valid <= 1'b0;
    end
  end

endmodule
