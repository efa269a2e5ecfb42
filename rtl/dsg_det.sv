// Windowed soft-output detector

// Assertions are disabled by the reset, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_det
  import dsg_pkg::*;
  import dsg_det_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE,
    parameter type req_t = dsg_det_req_t,
    parameter type rsp_t = dsg_det_rsp_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  req_t                         req,
    output rsp_t                         rsp,
    output dsg_smp_rd_t                  smp_rd,
    input  logic        [SMP_WORD_W-1:0] smp_data,
    output dsg_llr_rd_t                  ext_rd,
    input  logic        [LLR_WORD_W-1:0] ext_data,
    output dsg_llr_wr_t                  chn_wr
);

  localparam int unsigned ENGINES = CFG.engines;
  localparam int unsigned WR_COUNT_W = $clog2(BLOCK_COLS + 1);
  localparam int unsigned FINISH_STAGES = 10;

  logic                          busy_q;
  logic                          done_q;
  logic      [   SLOT_IDX_W-1:0] slot_q;
  logic                          prior_on_q;
  logic      [              3:0] start_state_q;
  logic      [      ENGINES-1:0] go_q;
  logic      [   WR_COUNT_W-1:0] wr_count_q;
  logic      [FINISH_STAGES-1:0] finish_q;
  logic                          sums_applied_q;
  logic                          accept;

  det_pass_t                     pass;
  det_var_t                      var_run;
  logic                          gather;
  det_sums_t                     eng_sums       [ENGINES];

  logic      [      ENGINES-1:0] eng_smp_valid;
  logic      [   SMP_ADDR_W-1:0] eng_smp_addr   [ENGINES];
  logic      [      ENGINES-1:0] eng_ext_valid;
  logic      [    COL_IDX_W-1:0] eng_ext_col    [ENGINES];
  logic      [      ENGINES-1:0] eng_chn_valid;
  logic      [    COL_IDX_W-1:0] eng_chn_col    [ENGINES];
  logic      [   LLR_WORD_W-1:0] eng_chn_data   [ENGINES];
  logic      [   SMP_ADDR_W-1:0] smp_addr_any;
  logic      [    COL_IDX_W-1:0] ext_col_any;
  logic      [    COL_IDX_W-1:0] chn_col_any;
  logic      [   LLR_WORD_W-1:0] chn_data_any;
  logic                          smp_valid_q;
  logic      [   SMP_ADDR_W-1:0] smp_addr_q;
  logic                          ext_valid_q;
  logic      [    COL_IDX_W-1:0] ext_col_q;
  logic                          chn_valid_q;
  logic      [    COL_IDX_W-1:0] chn_col_q;
  logic      [   LLR_WORD_W-1:0] chn_data_q;

  // Refuse an engine count that does not divide the code, since every engine takes an equal segment
  if (ENGINES == 0 || CODE_BITS % ENGINES != 0) begin : g_engines_divide
    $error("dsg_det: %0d engines do not divide the %0d code bits", ENGINES, CODE_BITS);
  end

  assign accept = req.start & ~req.cancel & (~busy_q | done_q);

  // Hold the pass parameters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q        <= '0;
      prior_on_q    <= 1'b0;
      start_state_q <= '0;
    end else if (accept) begin
      slot_q <= req.slot;
      prior_on_q <= (req.desc.global_iter != '0);
      start_state_q <= {
        req.desc.sm_tail[0], req.desc.sm_tail[1], req.desc.sm_tail[2], req.desc.sm_tail[3]
      };
    end
  end

  // Running set, slot copies and the pass set
  dsg_det_set #(
      .CFG(CFG)
  ) u_set (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (accept),
      .slot     (req.slot),
      .desc     (req.desc),
      .sums     (eng_sums[ENGINES-1]),
      .shift    (finish_q[FINISH_STAGES-4]),
      .add      (finish_q[FINISH_STAGES-3]),
      .normalize(finish_q[FINISH_STAGES-2]),
      .apply    (finish_q[FINISH_STAGES-1] & ~req.cancel),
      .pass     (pass),
      .var_run  (var_run),
      .gather   (gather)
  );

  // Start the engines one clock apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_q <= '0;
    end else if (req.cancel) begin
      go_q <= '0;
    end else begin
      go_q <= {go_q[ENGINES-2:0], accept};
    end
  end

  // Engines
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    dsg_det_engine #(
        .CFG   (CFG),
        .ENGINE(e)
    ) u_engine (
        .clk        (clk),
        .rst_n      (rst_n),
        .go         (go_q[e]),
        .cancel     (req.cancel),
        .prior_on   (prior_on_q),
        .start_state(start_state_q),
        .pass       (pass),
        .var_run    (var_run),
        .gather     (gather),
        .sums_in    ((e == 0) ? '0 : eng_sums[(e+ENGINES-1)%ENGINES]),
        .sums       (eng_sums[e]),
        .smp_valid  (eng_smp_valid[e]),
        .smp_addr   (eng_smp_addr[e]),
        .smp_data   (smp_data),
        .ext_valid  (eng_ext_valid[e]),
        .ext_col    (eng_ext_col[e]),
        .ext_data   (ext_data),
        .chn_valid  (eng_chn_valid[e]),
        .chn_col    (eng_chn_col[e]),
        .chn_data   (eng_chn_data[e])
    );
  end

  // Merge engine requests, at most one per port
  always_comb begin
    smp_addr_any = '0;
    ext_col_any  = '0;
    chn_col_any  = '0;
    chn_data_any = '0;
    for (int e = 0; e < ENGINES; e++) begin
      smp_addr_any |= eng_smp_valid[e] ? eng_smp_addr[e] : '0;
      ext_col_any |= eng_ext_valid[e] ? eng_ext_col[e] : '0;
      chn_col_any |= eng_chn_valid[e] ? eng_chn_col[e] : '0;
      chn_data_any |= eng_chn_valid[e] ? eng_chn_data[e] : '0;
    end
  end

  // Register memory requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_valid_q <= 1'b0;
      ext_valid_q <= 1'b0;
      chn_valid_q <= 1'b0;
    end else begin
      smp_valid_q <= (|eng_smp_valid) & ~req.cancel;
      ext_valid_q <= (|eng_ext_valid) & ~req.cancel;
      chn_valid_q <= (|eng_chn_valid) & ~req.cancel;
    end
  end

  always_ff @(posedge clk) begin
    smp_addr_q <= smp_addr_any;
    ext_col_q  <= ext_col_any;
    chn_col_q  <= chn_col_any;
    chn_data_q <= chn_data_any;
  end

  assign smp_rd = '{valid: smp_valid_q, slot: slot_q, addr: smp_addr_q};
  assign ext_rd = '{valid: ext_valid_q, slot: slot_q, col: ext_col_q};
  assign chn_wr = '{valid: chn_valid_q, slot: slot_q, col: chn_col_q, data: chn_data_q};

  // Track the pass, then finish once the last sums are applied
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q         <= 1'b0;
      done_q         <= 1'b0;
      sums_applied_q <= 1'b0;
      wr_count_q     <= '0;
      finish_q       <= '0;
    end else if (req.cancel) begin
      busy_q         <= 1'b0;
      done_q         <= 1'b0;
      sums_applied_q <= 1'b0;
      wr_count_q     <= '0;
      finish_q       <= '0;
    end else begin
      finish_q       <= {finish_q[FINISH_STAGES-2:0], 1'b0};
      done_q         <= finish_q[FINISH_STAGES-1];
      sums_applied_q <= finish_q[FINISH_STAGES-1] & gather;
      if (accept) begin
        busy_q     <= 1'b1;
        wr_count_q <= '0;
      end else if (done_q) begin
        busy_q <= 1'b0;
      end
      if (|eng_chn_valid) begin
        wr_count_q  <= wr_count_q + 1'b1;
        finish_q[0] <= (wr_count_q == WR_COUNT_W'(BLOCK_COLS - 1));
      end
    end
  end

  assign rsp.busy = busy_q;
  assign rsp.done = done_q;
  assign rsp.sums_applied = sums_applied_q;

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) req.start |-> !busy_q || done_q);
  one_sample_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(eng_smp_valid));
  one_prior_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(eng_ext_valid));
  one_llr_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(eng_chn_valid));
  done_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.done |-> rsp.busy);
  sums_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.sums_applied |-> rsp.done);
  requests_while_busy :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (smp_rd.valid || ext_rd.valid || chn_wr.valid) |-> busy_q
  );
  no_request_after_cancel :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    req.cancel |=> !(smp_rd.valid || ext_rd.valid || chn_wr.valid || rsp.done || rsp.busy)
  );
`endif

endmodule
// verilator lint_on SYNCASYNCNET
