// Detector engine

module dsg_det_engine
  import dsg_pkg::*;
  import dsg_det_pkg::*;
#(
    parameter dsg_cfg_t    CFG    = DSG_LARGE,
    parameter int unsigned ENGINE = 0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       go,
    input  logic                       cancel,
    input  logic                       prior_on,
    input  logic      [           3:0] start_state,
    input  det_pass_t                  pass,
    input  det_var_t                   var_run,
    input  logic                       gather,
    input  det_sums_t                  sums_in,
    output det_sums_t                  sums,
    output logic                       smp_valid,
    output logic      [SMP_ADDR_W-1:0] smp_addr,
    input  logic      [SMP_WORD_W-1:0] smp_data,
    output logic                       ext_valid,
    output logic      [ COL_IDX_W-1:0] ext_col,
    input  logic      [LLR_WORD_W-1:0] ext_data,
    output logic                       chn_valid,
    output logic      [ COL_IDX_W-1:0] chn_col,
    output logic      [LLR_WORD_W-1:0] chn_data
);

  // Segment geometry
  localparam int unsigned SEG = CODE_BITS / CFG.engines;
  localparam int unsigned STEPS = SEG + 2 * WARMUP;
  localparam int unsigned FIRST_BIT = ENGINE * SEG;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned K_W = 17;
  localparam int unsigned WORD_SHIFT = $clog2(SMP_PER_WORD);
  localparam int unsigned COL_SHIFT = $clog2(CIRC);
  localparam int unsigned SMP_OFFSET = (SMP_PER_WORD - WARMUP % SMP_PER_WORD) % SMP_PER_WORD;
  localparam int unsigned LLR_OFFSET = (CIRC - WARMUP % CIRC) % CIRC;

  // Pipeline stages, counted from the fetch clock
  // The request register of dsg_det and the read data register of the buffer come before
  // the sample stage.
  localparam int unsigned ST_SAMPLE = 3;
  localparam int unsigned ST_BMU = 4;
  localparam int unsigned ST_ACS = 11;
  localparam int unsigned ST_SOVA = 12;
  localparam int unsigned ST_SELECT = 14;
  localparam int unsigned ST_ASSEMBLE = 15;
  localparam int unsigned PRIOR_DELAY = WARMUP + ST_SELECT - ST_BMU;
  localparam int unsigned GATHER_FROM = 2 * WARMUP + 4;

  typedef struct packed {
    logic valid;
    logic act;
    logic first;
    logic smp_load;
    logic pri_load;
    logic post;
    logic post_bit;
    logic out;
    logic col_end;
    logic gather;
    logic last;
  } tag_t;

  logic                                     run_q;
  logic        [     STEP_W-1:0]            step_q;
  logic        [     STEP_W-1:0]            step_idx;
  logic signed [        K_W-1:0]            bit_idx;
  logic        [  COL_SHIFT-1:0]            out_low;
  tag_t                                     fetch_tag;
  tag_t                                     tag_q         [ST_ASSEMBLE:1];

  logic        [ SMP_WORD_W-1:0]            smp_shift_q;
  logic        [ LLR_WORD_W-1:0]            pri_shift_q;
  logic        [      SMP_W-1:0]            smp_now;
  logic signed [      LLR_W-1:0]            pri_now;
  logic signed [       EQ_W-1:0]            sample_q;
  logic                                     erased_q;
  logic signed [      LLR_W-1:0]            prior_q;
  logic signed [      LLR_W-1:0]            prior_line_q  [  PRIOR_DELAY];
  logic signed [       EQ_W-1:0]            smp_line_q    [  PRIOR_DELAY];
  logic        [PRIOR_DELAY-1:0]            erased_line_q;

  det_bm_t                                  bm;
  det_ivar_t                                ivar_q;
  logic        [     STATES-1:0][ PM_W-1:0] metric;
  logic        [     STATES-1:0]            decision;
  logic        [     STATES-1:0][REL_W-1:0] delta;
  logic                                     hard;
  logic        [      REL_W-1:0]            reliability;
  logic signed [      LLR_W-1:0]            llr_q;
  logic        [ LLR_WORD_W-1:0]            assembly_q;
  logic                                     full_q;
  logic        [  COL_IDX_W-1:0]            col_q;

  // Step through the segment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      step_q <= '0;
    end else if (cancel) begin
      run_q  <= 1'b0;
      step_q <= '0;
    end else if (go) begin
      run_q  <= 1'b1;
      step_q <= STEP_W'(1);
    end else if (run_q) begin
      run_q  <= (step_q != STEP_W'(STEPS - 1));
      step_q <= step_q + 1'b1;
    end
  end

  // Decode the fetched step
  always_comb begin
    step_idx = go ? '0 : step_q;
    bit_idx = K_W'(FIRST_BIT) - K_W'(WARMUP) + K_W'(step_idx);
    out_low = COL_SHIFT'(bit_idx - K_W'(WARMUP));
    fetch_tag.valid = (go | run_q) & ~cancel;
    fetch_tag.act = (bit_idx >= 0);
    fetch_tag.first = (step_idx == '0);
    fetch_tag.smp_load = fetch_tag.act && ((step_idx == '0) || (bit_idx[WORD_SHIFT-1:0] == '0));
    fetch_tag.pri_load = prior_on && fetch_tag.act && (bit_idx < K_W'(CODE_BITS)) &&
        ((step_idx == '0) || (bit_idx[COL_SHIFT-1:0] == '0));
    fetch_tag.post = (bit_idx >= K_W'(CODE_BITS));
    fetch_tag.post_bit = ~bit_idx[1];
    fetch_tag.out = (32'(step_idx) >= 2 * WARMUP);
    fetch_tag.col_end = (out_low == '1);
    fetch_tag.gather = (32'(step_idx) >= GATHER_FROM);
    fetch_tag.last = (step_idx == STEP_W'(STEPS - 1));
  end

  assign smp_valid = fetch_tag.valid & fetch_tag.smp_load;
  assign smp_addr  = SMP_ADDR_W'(bit_idx >>> WORD_SHIFT);
  assign ext_valid = fetch_tag.valid & fetch_tag.pri_load;
  assign ext_col   = COL_IDX_W'(bit_idx >>> COL_SHIFT);

  // Carry step tags down the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s <= ST_ASSEMBLE; s++) begin
        tag_q[s] <= '0;
      end
    end else begin
      tag_q[1] <= fetch_tag;
      for (int s = 2; s <= ST_ASSEMBLE; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
      if (cancel) begin
        for (int s = 1; s <= ST_ASSEMBLE; s++) begin
          tag_q[s].valid <= 1'b0;
        end
      end
    end
  end

  // Take samples and priors from the returned words
  always_comb begin
    if (tag_q[ST_SAMPLE].smp_load) begin
      smp_now = tag_q[ST_SAMPLE].first ? smp_data[SMP_OFFSET*SMP_W+:SMP_W] : smp_data[SMP_W-1:0];
    end else begin
      smp_now = smp_shift_q[SMP_W-1:0];
    end
    if (tag_q[ST_SAMPLE].pri_load) begin
      pri_now = tag_q[ST_SAMPLE].first ? ext_data[LLR_OFFSET*LLR_W+:LLR_W] : ext_data[LLR_W-1:0];
    end else begin
      pri_now = pri_shift_q[LLR_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (tag_q[ST_SAMPLE].smp_load) begin
      smp_shift_q <= tag_q[ST_SAMPLE].first ? smp_data >> ((SMP_OFFSET + 1) * SMP_W) :
          smp_data >> SMP_W;
    end else begin
      smp_shift_q <= smp_shift_q >> SMP_W;
    end
    if (tag_q[ST_SAMPLE].pri_load) begin
      pri_shift_q <= tag_q[ST_SAMPLE].first ? ext_data >> ((LLR_OFFSET + 1) * LLR_W) :
          ext_data >> LLR_W;
    end else begin
      pri_shift_q <= pri_shift_q >> LLR_W;
    end
    sample_q <= smp_now[EQ_W-1:0];
    erased_q <= smp_now[EQ_W] | ~tag_q[ST_SAMPLE].act;
    prior_q  <= (prior_on && tag_q[ST_SAMPLE].act && !tag_q[ST_SAMPLE].post) ? pri_now : '0;
  end

  // Delay priors and samples to the output of their bit
  always_ff @(posedge clk) begin
    prior_line_q[0] <= prior_q;
    smp_line_q[0]   <= sample_q;
    erased_line_q   <= {erased_line_q[PRIOR_DELAY-2:0], erased_q};
    for (int d = 1; d < PRIOR_DELAY; d++) begin
      prior_line_q[d] <= prior_line_q[d-1];
      smp_line_q[d]   <= smp_line_q[d-1];
    end
  end

  // Copy the inverse variances into the engine
  // One register feeds every engine's pass set, and this copy keeps that fan-out
  // out of the clock of the weighting multiply. It loads when the engine's first
  // step enters the branch metric unit, five clocks before its first weighting,
  // and the engine's own enable keeps synthesis from merging the copies.
  always_ff @(posedge clk) begin
    if (tag_q[ST_BMU].valid && tag_q[ST_BMU].first) begin
      ivar_q <= pass.ivar;
    end
  end

  // Branch metrics
  dsg_det_bmu u_bmu (
      .clk     (clk),
      .first   (tag_q[ST_BMU].first),
      .sample  (sample_q),
      .erased  (erased_q),
      .prior   (prior_q),
      .post    (tag_q[ST_BMU].post),
      .post_bit(tag_q[ST_BMU].post_bit),
      .level   (pass.level),
      .coef1   (pass.coef1),
      .coef2   (pass.coef2),
      .bias    (pass.bias),
      .ivar    (ivar_q),
      .logvar  (pass.logvar),
      .bm      (bm)
  );

  // Path metrics
  dsg_det_acs #(
      .KNOWN_START(ENGINE == 0)
  ) u_acs (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (go),
      .start_state(start_state),
      .step       (tag_q[ST_ACS].valid & tag_q[ST_ACS].act),
      .bm         (bm),
      .metric     (metric),
      .decision   (decision),
      .delta      (delta)
  );

  // Survivors and soft output
  dsg_det_sova u_sova (
      .clk        (clk),
      .init       (go),
      .step       (tag_q[ST_SOVA].valid & tag_q[ST_SOVA].act),
      .metric     (metric),
      .decision   (decision),
      .delta      (delta),
      .hard       (hard),
      .reliability(reliability)
  );

  // Gather noise statistics from the hard decisions
  dsg_det_stats u_stats (
      .clk    (clk),
      .rst_n  (rst_n),
      .init   (go),
      .cancel (cancel),
      .take   (gather & tag_q[ST_SELECT].valid & tag_q[ST_SELECT].out & tag_q[ST_SELECT].gather),
      .last   (tag_q[ST_SELECT].valid & tag_q[ST_SELECT].last),
      .hard   (hard),
      .sample (smp_line_q[PRIOR_DELAY-1]),
      .erased (erased_line_q[PRIOR_DELAY-1]),
      .level  (pass.level),
      .coef1  (pass.coef1),
      .coef2  (pass.coef2),
      .bias   (pass.bias),
      .var_run(var_run),
      .sums_in(sums_in),
      .sums   (sums)
  );

  // Remove the prior and saturate
  always_ff @(posedge clk) begin
    logic signed [LLR_W+1:0] total;
    logic signed [LLR_W+1:0] extrinsic;
    total = hard ? -(LLR_W + 2)'(reliability) : (LLR_W + 2)'(reliability);
    extrinsic = total - (LLR_W + 2)'(prior_line_q[PRIOR_DELAY-1]);
    if (extrinsic > (LLR_W + 2)'(LLR_MAX)) begin
      llr_q <= LLR_W'(LLR_MAX);
    end else if (extrinsic < -(LLR_W + 2)'(LLR_MAX)) begin
      llr_q <= LLR_W'(-LLR_MAX);
    end else begin
      llr_q <= LLR_W'(extrinsic);
    end
  end

  // Assemble block-column words
  always_ff @(posedge clk) begin
    if (tag_q[ST_ASSEMBLE].valid && tag_q[ST_ASSEMBLE].out) begin
      assembly_q <= {llr_q, assembly_q[LLR_WORD_W-1:LLR_W]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= 1'b0;
      col_q  <= '0;
    end else begin
      full_q <= tag_q[ST_ASSEMBLE].valid && tag_q[ST_ASSEMBLE].out &&
          tag_q[ST_ASSEMBLE].col_end && !cancel;
      if (go) begin
        col_q <= COL_IDX_W'(FIRST_BIT / CIRC);
      end else if (full_q) begin
        col_q <= col_q + 1'b1;
      end
    end
  end

  assign chn_valid = full_q;
  assign chn_col   = col_q;
  assign chn_data  = assembly_q;

`ifndef SYNTHESIS
  go_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> !run_q);
  write_in_segment :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    chn_valid |-> (32'(chn_col) < (FIRST_BIT + SEG) / CIRC)
  );
`endif

endmodule
