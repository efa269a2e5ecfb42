// Detector add-compare-select

module dsg_det_acs
  import dsg_pkg::*;
  import dsg_det_pkg::*;
#(
    parameter bit KNOWN_START = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            init,
    input  logic    [       3:0]            start_state,
    input  logic                            step,
    input  det_bm_t                         bm,
    output logic    [STATES-1:0][ PM_W-1:0] metric,
    output logic    [STATES-1:0]            decision,
    output logic    [STATES-1:0][REL_W-1:0] delta
);

  // Share one model of this unit among all engines to keep Verilator builds short
  // verilator no_inline_module

  localparam int unsigned SUM_W = PM_W + 1;
  localparam logic [PM_W-1:0] HALF = PM_W'(1) << (PM_W - 1);

  logic              norm_q;
  logic              all_high;
  logic [  PM_W-1:0] metric_in[STATES];
  logic [ SUM_W-1:0] cand0    [STATES];
  logic [ SUM_W-1:0] cand1    [STATES];
  logic [   SUM_W:0] diff10   [STATES];
  logic [   SUM_W:0] diff01   [STATES];
  logic [STATES-1:0] pick1;
  logic [STATES-1:0] overflow;

  // Subtract the half range flagged last step
  always_comb begin
    all_high = 1'b1;
    for (int s = 0; s < STATES; s++) begin
      metric_in[s] = norm_q ? (metric[s] & ~HALF) : metric[s];
      all_high &= metric[s][PM_W-1];
    end
  end

  // Add and compare both branches into each state
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      logic [3:0] pred0;
      logic [3:0] pred1;
      pred0 = {s[2:0], 1'b0};
      pred1 = {s[2:0], 1'b1};
      cand0[s] = SUM_W'(metric_in[pred0]) + SUM_W'(bm[{s[3:0], 1'b0}]);
      cand1[s] = SUM_W'(metric_in[pred1]) + SUM_W'(bm[{s[3:0], 1'b1}]);
      diff10[s] = (SUM_W + 1)'(cand1[s]) - (SUM_W + 1)'(cand0[s]);
      diff01[s] = (SUM_W + 1)'(cand0[s]) - (SUM_W + 1)'(cand1[s]);
      pick1[s] = diff10[s][SUM_W];
      overflow[s] = cand0[s][SUM_W-1] | cand1[s][SUM_W-1];
    end
  end

  // Select survivors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric <= '0;
      norm_q <= 1'b0;
    end else if (init) begin
      for (int s = 0; s < STATES; s++) begin
        metric[s] <= (KNOWN_START && (4'(s) != start_state)) ? PM_W'(PM_START) : '0;
      end
      norm_q <= 1'b0;
    end else if (step) begin
      for (int s = 0; s < STATES; s++) begin
        metric[s] <= pick1[s] ? cand1[s][PM_W-1:0] : cand0[s][PM_W-1:0];
      end
      norm_q <= all_high & ~norm_q;
    end
  end

  // Saturate a candidate gap in whole LLR steps
  function automatic logic [REL_W-1:0] gap_steps(input logic [SUM_W-METRIC_FRAC:0] whole);
    logic [REL_W-1:0] steps;
    steps = REL_W'(whole);
    if (whole >= (SUM_W - METRIC_FRAC + 1)'(REL_MAX)) begin
      steps = REL_W'(REL_MAX);
    end
    return steps;
  endfunction

  // Record decisions and reliabilities
  // Saturate both differences before the select, which keeps this path inside the clock.
  // Dropping the eighths rounds each reliability down.
  always_ff @(posedge clk) begin
    for (int s = 0; s < STATES; s++) begin
      logic [REL_W-1:0] gap01;
      logic [REL_W-1:0] gap10;
      gap01 = gap_steps(diff01[s][SUM_W:METRIC_FRAC]);
      gap10 = gap_steps(diff10[s][SUM_W:METRIC_FRAC]);
      decision[s] <= pick1[s];
      delta[s] <= pick1[s] ? gap01 : gap10;
    end
  end

`ifndef SYNTHESIS
  metric_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) step && !init |-> overflow == '0);
`endif

`ifdef FORMAL
  metric_no_overflow_plain :
  assert property (@(posedge clk) !rst_n || !step || init || overflow == '0);
`endif

endmodule
