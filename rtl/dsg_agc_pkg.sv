// Tone magnitude and gain step arithmetic

package dsg_agc_pkg;
  import dsg_acq_table_pkg::*;

  localparam int unsigned CORR_W = 16;
  localparam int unsigned LOG_W = 12;
  localparam int unsigned MAG_W = 18;
  localparam int unsigned GSTEP_W = 14;
  localparam int unsigned LOG_REF = 1025;

  // Leading-one logarithm, 128 steps per octave
  function automatic logic [LOG_W-1:0] log_code(input logic [CORR_W-1:0] x);
    logic [3:0] lead;
    // verilator lint_off UNUSEDSIGNAL
    logic [CORR_W+5:0] scaled;
    // verilator lint_on UNUSEDSIGNAL
    lead = '0;
    for (int b = 0; b < CORR_W; b++) begin
      if (x[b]) lead = 4'(b);
    end
    scaled = {x, 6'b000000} >> lead;
    return LOG_W'({lead, 7'b0000000}) + LOG_W'(ACQ_LOG[scaled[5:0]]);
  endfunction

  function automatic logic [CORR_W-1:0] magnitude(input logic signed [CORR_W-1:0] x);
    return x[CORR_W-1] ? CORR_W'(-x) : CORR_W'(x);
  endfunction

  // Longer and shorter leg of a correlator vector
  typedef struct packed {
    logic [CORR_W-1:0] longer;
    logic [CORR_W-1:0] shorter;
  } legs_t;

  function automatic legs_t tone_legs(input logic signed [CORR_W-1:0] in_phase,
                                      input logic signed [CORR_W-1:0] quadrature);
    logic  [CORR_W-1:0] abs_i;
    logic  [CORR_W-1:0] abs_q;
    legs_t              legs;
    abs_i = magnitude(in_phase);
    abs_q = magnitude(quadrature);
    legs.longer = (abs_i >= abs_q) ? abs_i : abs_q;
    legs.shorter = (abs_i >= abs_q) ? abs_q : abs_i;
    return legs;
  endfunction

  // Magnitude estimate max - max/8 + min/2, never below max
  function automatic logic [MAG_W-1:0] tone_magnitude(input legs_t legs);
    logic [MAG_W-1:0] blend;
    blend = MAG_W'(legs.longer) - MAG_W'(legs.longer >> 3) + MAG_W'(legs.shorter >> 1);
    return (blend > MAG_W'(legs.longer)) ? blend : MAG_W'(legs.longer);
  endfunction

  // Gain step in codes from the magnitude estimate
  function automatic logic signed [GSTEP_W-1:0] tone_gain_step(input logic [MAG_W-1:0] tone_mag);
    logic [CORR_W-1:0] mag_clip;
    mag_clip = (tone_mag > MAG_W'(2 ** CORR_W - 1)) ? '1 : CORR_W'(tone_mag);
    if (tone_mag == '0) begin
      return '0;
    end
    return GSTEP_W'((int'(LOG_REF) - int'(log_code(mag_clip)) + 2) >>> 2);
  endfunction

endpackage
