// Front-end model against the NumPy model

module tb_fe_model;
  import dsg_pkg::*;

  localparam int unsigned MAX_CLOCKS = 16384;
  localparam int unsigned WATCHDOG = 20000;

  logic clk;
  logic rst_n;
  logic start;
  int phase_offset;
  logic [PHASE_W-1:0] fe_phase;
  logic [GAIN_W-1:0] fe_gain;
  logic [POLE_W-1:0] fe_pole;

  logic adc_valid_8;
  logic [7:0][ADC_W-1:0] adc_sample_8;
  logic playing_8;
  int word_8;
  logic adc_valid_4;
  logic [3:0][ADC_W-1:0] adc_sample_4;
  logic playing_4;
  int word_4;

  logic [31:0] codes[MAX_CLOCKS];
  logic [63:0] expected_8[MAX_CLOCKS];
  logic [63:0] expected_4[MAX_CLOCKS];

  string vec;
  int wave_words;
  int clocks;
  int errors;
  int valid_8;
  int valid_4;
  int cycle;

  dsg_fe_model #(
      .LANES(8)
  ) u_fe_8 (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .phase_offset(phase_offset),
      .fe_phase    (fe_phase),
      .fe_gain     (fe_gain),
      .fe_pole     (fe_pole),
      .adc_valid   (adc_valid_8),
      .adc_sample  (adc_sample_8),
      .playing     (playing_8),
      .word        (word_8)
  );

  dsg_fe_model #(
      .LANES(4)
  ) u_fe_4 (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .phase_offset(phase_offset),
      .fe_phase    (fe_phase),
      .fe_gain     (fe_gain),
      .fe_pole     (fe_pole),
      .adc_valid   (adc_valid_4),
      .adc_sample  (adc_sample_4),
      .playing     (playing_4),
      .word        (word_4)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Compare one build's word with the expected word
  function automatic int check_word(input int lanes, input int n, input logic valid,
                                    input logic [7:0][ADC_W-1:0] samples,
                                    input logic [63:0] expected);
    int bad;
    bad = 0;
    if (valid !== expected[63]) begin
      $display("mismatch: %0d lanes clock %0d adc_valid %0b expected %0b", lanes, n, valid,
               expected[63]);
      bad = 1;
    end else if (valid) begin
      for (int lane = 0; lane < lanes; lane++) begin
        if (samples[lane] !== expected[6*lane+:6]) begin
          $display("mismatch: %0d lanes clock %0d lane %0d sample %0d expected %0d", lanes, n,
                   lane, $signed(samples[lane]), $signed(expected[6*lane+:6]));
          bad = 1;
        end
      end
    end
    return bad;
  endfunction

  initial begin
    int fd;
    int count;
    cycle = 0;
    errors = 0;
    valid_8 = 0;
    valid_4 = 0;
    rst_n = 1'b0;
    start = 1'b0;
    fe_phase = '0;
    fe_gain = '0;
    fe_pole = '0;

    // Read the vectors
    if (!$value$plusargs("vec=%s", vec)) begin
      $display("TEST FAILED: no +vec=<dir>");
      $fatal(1, "no vectors");
    end
    fd = $fopen({vec, "/meta.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/meta.txt", vec);
      $fatal(1, "no vectors");
    end
    count = $fscanf(fd, "%d %d %d", wave_words, clocks, phase_offset);
    $fclose(fd);
    if (count != 3 || clocks > MAX_CLOCKS) begin
      $display("TEST FAILED: bad meta.txt");
      $fatal(1, "bad vectors");
    end
    u_fe_8.load({vec, "/wave.hex"}, wave_words);
    u_fe_4.load({vec, "/wave.hex"}, wave_words);
    $readmemh({vec, "/codes.hex"}, codes, 0, clocks - 1);
    $readmemh({vec, "/expected_8.hex"}, expected_8, 0, clocks - 1);
    $readmemh({vec, "/expected_4.hex"}, expected_4, 0, clocks - 1);
    $display("tb_fe_model: %0d clocks, phase offset %0d", clocks, phase_offset);

    // Reset
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Play the codes, one set a clock, and compare the next clock's word
    for (int n = 0; n < clocks; n++) begin
      start = (n == 0);
      fe_phase = codes[n][22:16];
      fe_gain = codes[n][15:8];
      fe_pole = codes[n][3:0];
      @(negedge clk);
      errors += check_word(8, n, adc_valid_8, adc_sample_8, expected_8[n]);
      errors += check_word(4, n, adc_valid_4, {24'b0, adc_sample_4}, expected_4[n]);
      valid_8 += int'(adc_valid_8);
      valid_4 += int'(adc_valid_4);
      if (n % 1000 == 0) $display("tb_fe_model: clock %0d, %0d mismatches", n, errors);
      if (errors > 20) break;
    end

    $display("tb_fe_model: %0d valid words at 8 lanes, %0d at 4 lanes", valid_8, valid_4);
    if (playing_8 || playing_4 || word_8 != valid_8 || word_4 != valid_4) begin
      $display("tb_fe_model: play did not end at the end of the waveform");
      errors++;
    end
    if (errors == 0 && valid_8 > 3000 && valid_4 > 6000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
      $error("front-end model mismatch");
    end
    $finish;
  end

endmodule
