// Detector testbench

`timescale 1ns / 1ps

module tb_det;
  import dsg_pkg::*;

  // Take the build's configuration, or the large build at another engine count
`ifdef DSG_DET_ENGINES
  localparam dsg_cfg_t CFG = '{
      lanes: DSG_LARGE.lanes,
      taps: DSG_LARGE.taps,
      lms: DSG_LARGE.lms,
      engines: `DSG_DET_ENGINES,
      slots: DSG_LARGE.slots,
      results: DSG_LARGE.results,
      readers: DSG_LARGE.readers
  };
`else
  localparam dsg_cfg_t CFG = DSG_BUILD;
`endif
  localparam int unsigned ENGINES = CFG.engines;
  localparam int unsigned SEG = CODE_BITS / ENGINES;
  localparam int unsigned PASS_LIMIT = SEG + 166;
  localparam int unsigned WATCHDOG = 4 * PASS_LIMIT;
  localparam int unsigned MAX_CASES = 16;
  localparam int unsigned RUN_FIELDS = 25;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.0 clk = ~clk;

  dsg_det_req_t                  req;
  dsg_det_rsp_t                  rsp;
  dsg_smp_rd_t                   smp_rd;
  logic         [SMP_WORD_W-1:0] smp_data;
  dsg_llr_rd_t                   ext_rd;
  logic         [LLR_WORD_W-1:0] ext_data;
  dsg_llr_wr_t                   chn_wr;

  dsg_det #(
      .CFG(CFG)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (req),
      .rsp     (rsp),
      .smp_rd  (smp_rd),
      .smp_data(smp_data),
      .ext_rd  (ext_rd),
      .ext_data(ext_data),
      .chn_wr  (chn_wr)
  );

  string                                   vec;
  int                                      errors = 0;
  int unsigned                             cycle = 0;
  int unsigned                             pass_cycles = 0;
  logic                   [SLOT_IDX_W-1:0] slot;
  logic                                    prior_on;

  logic                   [SMP_WORD_W-1:0] smp_mem          [ SMP_WORDS];
  logic                   [LLR_WORD_W-1:0] pri_mem          [BLOCK_COLS];
  logic                   [LLR_WORD_W-1:0] exp_llr          [BLOCK_COLS];
  logic                   [      CIRC-1:0] exp_bits         [BLOCK_COLS];
  logic                   [LLR_WORD_W-1:0] got_llr          [BLOCK_COLS];
  int                                      got_count        [BLOCK_COLS];

  int unsigned                             start_seen = 0;
  int unsigned                             done_seen = 0;
  logic                                    sums_seen = 1'b0;
  logic                   [LLR_WORD_W-1:0] keep_llr         [         6] [BLOCK_COLS];
  logic                   [SMP_WORD_W-1:0] keep_smp         [         3] [ SMP_WORDS];
  logic                   [      CIRC-1:0] keep_bits        [         3] [BLOCK_COLS];
  dsg_det_pkg::det_pass_t                  keep_set         [         2];

  // Count clocks and note the start and done of each pass
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (req.start) begin
      start_seen <= cycle;
    end
    if (rsp.done) begin
      done_seen <= cycle;
      sums_seen <= rsp.sums_applied;
    end
    if (rsp.sums_applied && !rsp.done) begin
      $error("tb_det: sums_applied without done");
      errors++;
    end
  end

  // Serve the slot memories two clocks after each request, as the buffer does
  logic [SMP_WORD_W-1:0] smp_word;
  logic [LLR_WORD_W-1:0] ext_word;

  always @(posedge clk) begin
    smp_word <= 'x;
    ext_word <= 'x;
    smp_data <= smp_word;
    ext_data <= ext_word;
    if (smp_rd.valid) begin
      if (smp_rd.slot != slot || 32'(smp_rd.addr) >= SMP_WORDS) begin
        $error("tb_det: sample read of slot %0d word %0d out of the grant", smp_rd.slot,
               smp_rd.addr);
        errors++;
      end else begin
        smp_word <= smp_mem[smp_rd.addr];
      end
    end
    if (ext_rd.valid) begin
      if (!prior_on || ext_rd.slot != slot || 32'(ext_rd.col) >= BLOCK_COLS) begin
        $error("tb_det: prior read of slot %0d column %0d not expected", ext_rd.slot, ext_rd.col);
        errors++;
      end else begin
        ext_word <= pri_mem[ext_rd.col];
      end
    end
    if (chn_wr.valid) begin
      if (chn_wr.slot != slot || 32'(chn_wr.col) >= BLOCK_COLS) begin
        $error("tb_det: LLR write of slot %0d column %0d out of the grant", chn_wr.slot,
               chn_wr.col);
        errors++;
      end else begin
        got_llr[chn_wr.col]   <= chn_wr.data;
        got_count[chn_wr.col] <= got_count[chn_wr.col] + 1;
      end
    end
  end

  // Check the best state of every engine against the lowest-index minimum
  // The choice lands in best_q two clocks after the metrics it was made from.
  int unsigned best_checked = 0;
  int unsigned best_ties = 0;

  for (genvar e = 0; e < ENGINES; e++) begin : g_best
    logic [3:0] expected[2];
    logic       known   [2];

    initial begin
      known[0] = 1'b0;
      known[1] = 1'b0;
    end

    always @(posedge clk) begin
      logic [3:0] lowest;
      int         count;

      // Compare the choice made from the metrics of two clocks ago
      if (known[1]) begin
        best_checked <= best_checked + 1;
        if (dut.g_engine[e].u_engine.u_sova.best_q !== expected[1]) begin
          if (errors < 8) begin
            $display("tb_det: engine %0d best state %0d, lowest minimum %0d", e,
                     dut.g_engine[e].u_engine.u_sova.best_q, expected[1]);
          end
          errors++;
        end
      end

      // Find the lowest state with the minimum metric
      lowest = '0;
      count  = 1;
      for (int s = 1; s < int'(dsg_det_pkg::STATES); s++) begin
        if (dut.g_engine[e].u_engine.u_sova.metric[s] <
            dut.g_engine[e].u_engine.u_sova.metric[lowest]) begin
          lowest = 4'(s);
          count  = 1;
        end else if (dut.g_engine[e].u_engine.u_sova.metric[s] ==
                     dut.g_engine[e].u_engine.u_sova.metric[lowest]) begin
          count++;
        end
      end
      if (count > 1 && !$isunknown(dut.g_engine[e].u_engine.u_sova.metric)) begin
        best_ties <= best_ties + 1;
      end
      expected[1] <= expected[0];
      known[1]    <= known[0];
      expected[0] <= lowest;
      known[0]    <= rst_n && !$isunknown(dut.g_engine[e].u_engine.u_sova.metric);
    end
  end

  function automatic logic signed [LLR_W-1:0] llr_at(input logic [LLR_WORD_W-1:0] word,
                                                     input int i);
    return word[LLR_W*i+:LLR_W];
  endfunction

  // Wait until the clock of done
  task automatic wait_done(input int unsigned start_cycle);
    forever begin
      @(negedge clk);
      if (rsp.done) begin
        break;
      end
      if (cycle - start_cycle > WATCHDOG) begin
        $display("tb_det: watchdog, no done after %0d clocks", WATCHDOG);
        $display("TEST FAILED");
        $fatal(1, "watchdog");
      end
    end
  endtask

  // Start a pass and wait for its end
  task automatic run_desc(input logic [SLOT_IDX_W-1:0] slot_now, input dsg_desc_t desc,
                          input int cancel_at, input bit chain = 1'b0);
    int unsigned start_cycle;
    for (int c = 0; c < BLOCK_COLS; c++) begin
      got_count[c] = 0;
    end
    slot = slot_now;
    prior_on = (desc.global_iter != 0);
    @(posedge clk);
    req <= '0;
    req.start <= 1'b1;
    req.slot <= slot;
    req.desc <= desc;
    @(posedge clk);
    start_cycle = cycle - 1;
    req.start <= 1'b0;
    if (cancel_at > 0) begin
      repeat (cancel_at - 1) @(posedge clk);
      req.cancel <= 1'b1;
      @(posedge clk);
      req.cancel <= 1'b0;
      // Expect silence from the clock after the cancel
      for (int n = 0; n < PASS_LIMIT; n++) begin
        #0.1;
        if (smp_rd.valid || ext_rd.valid || chn_wr.valid || rsp.done) begin
          $error("tb_det: activity %0d clocks after cancel", n + 1);
          errors++;
          break;
        end
        if (n >= 1 && rsp.busy) begin
          $error("tb_det: busy still high %0d clocks after cancel", n + 1);
          errors++;
          break;
        end
        @(posedge clk);
      end
      $display("tb_det: pass cancelled after %0d clocks, quiet afterwards", cancel_at);
      return;
    end
    wait_done(start_cycle);
    // Start the same pass again in the clock of done
    if (chain) begin
      req.start = 1'b1;
      @(posedge clk);
      req.start <= 1'b0;
      start_cycle = cycle;
      $display("tb_det: next pass started in the clock of done");
      wait_done(start_cycle);
    end
    @(posedge clk);
    #0.1;
    pass_cycles = done_seen - start_seen;
    if (rsp.busy) begin
      $error("tb_det: busy still high after done");
      errors++;
    end
    for (int c = 0; c < BLOCK_COLS; c++) begin
      if (got_count[c] != (chain ? 2 : 1)) begin
        $error("tb_det: column %0d written %0d times", c, got_count[c]);
        errors++;
      end
    end
    if (pass_cycles > PASS_LIMIT) begin
      $error("tb_det: pass took %0d clocks, limit %0d", pass_cycles, PASS_LIMIT);
      errors++;
    end
  endtask

  // Start a pass of the fixed detector on a random slot
  task automatic run_pass(input logic signed [TGT_W-1:0] g0, input logic signed [TGT_W-1:0] g1,
                          input logic signed [TGT_W-1:0] g2, input logic [3:0] tail,
                          input int global_iter, input int cancel_at, input bit chain = 1'b0);
    dsg_desc_t desc;
    desc = '0;
    desc.target_g0 = g0;
    desc.target_g1 = g1;
    desc.target_g2 = g2;
    desc.sm_tail = tail;
    desc.global_iter = ITER_W'(global_iter);
    run_desc(SLOT_IDX_W'($urandom_range(CFG.slots - 1)), desc, cancel_at, chain);
    if (cancel_at == 0 && sums_seen !== 1'b0) begin
      $error("tb_det: sums_applied with every detector zone field zero");
      errors++;
    end
  endtask

  // Check sums_applied at the last done
  task automatic check_sums(input string name, input logic expected);
    if (sums_seen !== expected) begin
      $error("tb_det: %s sums_applied %0d, expected %0d", name, sums_seen, expected);
      errors++;
    end
  endtask

  // Keep or compare the words of a pass
  task automatic keep_words(input int index);
    for (int c = 0; c < BLOCK_COLS; c++) begin
      keep_llr[index][c] = got_llr[c];
    end
  endtask

  function automatic int words_differ(input int index);
    int count = 0;
    for (int c = 0; c < BLOCK_COLS; c++) begin
      if (keep_llr[index][c] !== got_llr[c]) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic expect_same(input string name, input int index);
    int count;
    count = words_differ(index);
    if (count != 0) begin
      $error("tb_det: %s differs from its reference pass in %0d words", name, count);
      errors += count;
    end else begin
      $display("tb_det: %s equals its reference pass", name);
    end
  endtask

  // Compare the written words with the expected ones
  task automatic check_llr(input string name);
    int wrong = 0;
    for (int c = 0; c < BLOCK_COLS; c++) begin
      for (int i = 0; i < CIRC; i++) begin
        if (llr_at(got_llr[c], i) !== llr_at(exp_llr[c], i)) begin
          if (wrong < 8) begin
            $display("tb_det: %s bit %0d LLR %0d, expected %0d", name, CIRC * c + i, llr_at(
                     got_llr[c], i), llr_at(exp_llr[c], i));
          end
          wrong++;
        end
      end
    end
    if (wrong != 0) begin
      $error("tb_det: %s has %0d LLRs that differ from the model", name, wrong);
      errors += wrong;
    end
  endtask

  // Compare hard decisions with the written bits
  task automatic check_bits(input string name);
    int wrong = 0;
    for (int c = 0; c < BLOCK_COLS; c++) begin
      for (int i = 0; i < CIRC; i++) begin
        logic decided;
        decided = llr_at(got_llr[c], i) < 0;
        if (decided !== exp_bits[c][i] || llr_at(got_llr[c], i) == 0) begin
          if (wrong < 8) begin
            $display("tb_det: %s bit %0d decided from LLR %0d, written %0d", name, CIRC * c + i,
                     llr_at(got_llr[c], i), exp_bits[c][i]);
          end
          wrong++;
        end
      end
    end
    if (wrong != 0) begin
      $error("tb_det: %s has %0d hard decisions that differ from the written bits", name, wrong);
      errors += wrong;
    end
  endtask

  // Build a clean sector from random bits, with erasure pairs where asked
  task automatic make_sector(input logic signed [TGT_W-1:0] g0, input logic signed [TGT_W-1:0] g1,
                             input logic signed [TGT_W-1:0] g2, input logic [3:0] tail,
                             input bit erase, input int noise = 0);
    logic [2:0] window;
    window = {tail[0], tail[1], 1'b0};
    for (int c = 0; c < BLOCK_COLS; c++) begin
      for (int i = 0; i < CIRC; i++) begin
        exp_bits[c][i] = 1'($urandom);
      end
      pri_mem[c] = '0;
    end
    for (int k = 0; k < int'(SLOT_BITS); k++) begin
      logic bit_now;
      logic [SMP_W-1:0] byte_now;
      if (k < int'(CODE_BITS)) begin
        bit_now = exp_bits[k/CIRC][k%CIRC];
      end else begin
        bit_now = ((k - CODE_BITS) % 4) < 2;
      end
      window   = {bit_now, window[2:1]};
      byte_now = {1'b0, target_level(g0, g1, g2, {window[2], window[1], window[0]})};
      if (noise > 0) begin
        byte_now[EQ_W-1:0] = byte_now[EQ_W-1:0] + EQ_W'($urandom_range(2 * noise) - noise);
      end
      if (erase && ((k % 997) == 5 || (k % int'(SEG)) == SEG - 1 || (k % int'(SEG)) == 0)) begin
        byte_now[SMP_W-1]  = 1'b1;
        byte_now[EQ_W-1:0] = EQ_W'($urandom);
      end
      smp_mem[k/SMP_PER_WORD][SMP_W*(k%SMP_PER_WORD)+:SMP_W] = byte_now;
    end
  endtask

  // Run the cases the model wrote
  task automatic run_vectors();
    string dir;
    string name;
    string names[$];
    int    fd;
    int    g0;
    int    g1;
    int    g2;
    int    tail;
    int    global_iter;
    bit    runs_seen;
    runs_seen = 1'b0;
    dir = $sformatf("%s/e%0d", vec, ENGINES);
    fd = $fopen({dir, "/runs.txt"}, "r");
    if (fd != 0) begin
      $fclose(fd);
      $display("tb_det: runs from %s", dir);
      runs_seen = 1'b1;
      run_runs(dir);
    end
    fd = $fopen({dir, "/cases.txt"}, "r");
    if (fd == 0) begin
      if (runs_seen) begin
        return;
      end
      $display("tb_det: neither cases.txt nor runs.txt in %s", dir);
      $display("TEST FAILED");
      $fatal(1, "missing vectors");
    end
    while ($fscanf(
        fd, "%s", name
    ) == 1) begin
      names.push_back(name);
    end
    $fclose(fd);
    if (names.size() == 0) begin
      $display("tb_det: cases.txt lists no case");
      $display("TEST FAILED");
      $fatal(1, "no cases");
    end
    foreach (names[n]) begin
      fd = $fopen({dir, "/", names[n], ".desc"}, "r");
      if (fd == 0 || $fscanf(fd, "%d %d %d %d %d", g0, g1, g2, tail, global_iter) != 5) begin
        $display("tb_det: cannot read %s.desc", names[n]);
        $display("TEST FAILED");
        $fatal(1, "bad descriptor file");
      end
      $fclose(fd);
      $readmemh({dir, "/", names[n], ".smp"}, smp_mem);
      $readmemh({dir, "/", names[n], ".pri"}, pri_mem);
      $readmemh({dir, "/", names[n], ".llr"}, exp_llr);
      $readmemh({dir, "/", names[n], ".bits"}, exp_bits);
      $display("tb_det: case %s, target %0d %0d %0d, tail %0d, global iteration %0d", names[n], g0,
               g1, g2, tail, global_iter);
      run_pass(TGT_W'(g0), TGT_W'(g1), TGT_W'(g2), 4'(tail), global_iter, 0, n == names.size() - 1);
      $display("tb_det: case %s pass time %0d clocks", names[n], pass_cycles);
      check_llr(names[n]);
      if (names[n] == "clean") begin
        check_bits(names[n]);
      end
      // Cancel the first case in mid-pass, then run it again whole
      if (n == 0) begin
        run_pass(TGT_W'(g0), TGT_W'(g1), TGT_W'(g2), 4'(tail), global_iter, 100 + $urandom_range(
                 PASS_LIMIT - 300));
        run_pass(TGT_W'(g0), TGT_W'(g1), TGT_W'(g2), 4'(tail), global_iter, 0);
        $display("tb_det: case %s again after the cancel", names[n]);
        check_llr(names[n]);
      end
    end
  endtask

  // Run clean sectors made here and check the decisions
  task automatic run_directed();
    logic [3:0] tail;
    for (int n = 0; n < 3; n++) begin
      tail = 4'($urandom);
      if (n == 2) begin
        make_sector(6'sd6, 6'sd18, 6'sd10, tail, 1'b1);
        $display("tb_det: clean sector with erasures, asymmetric target, tail %0d", tail);
        run_pass(6'sd6, 6'sd18, 6'sd10, tail, 0, 0);
      end else begin
        make_sector(6'sd8, 6'sd16, 6'sd8, tail, n == 1);
        $display("tb_det: clean sector %0s erasures, tail %0d", (n == 1) ? "with" : "without",
                 tail);
        run_pass(6'sd8, 6'sd16, 6'sd8, tail, 0, 0);
      end
      $display("tb_det: pass time %0d clocks", pass_cycles);
      check_bits($sformatf("directed sector %0d", n));
      if (n == 0) begin
        run_pass(6'sd8, 6'sd16, 6'sd8, tail, 0, 100 + $urandom_range(PASS_LIMIT - 300));
      end
    end
  endtask

  // Compare the pass set of the last pass with a kept one
  task automatic expect_set(input string name, input int index);
    if (dut.u_set.pass_q !== keep_set[index]) begin
      $error("tb_det: %s ran on another pass set than its reference pass", name);
      errors++;
    end
  endtask

  // Keep and restore the sample image of a sector
  task automatic keep_sector(input int index);
    for (int w = 0; w < SMP_WORDS; w++) begin
      keep_smp[index][w] = smp_mem[w];
    end
    for (int c = 0; c < BLOCK_COLS; c++) begin
      keep_bits[index][c] = exp_bits[c];
    end
  endtask

  task automatic load_sector(input int index);
    for (int w = 0; w < SMP_WORDS; w++) begin
      smp_mem[w] = keep_smp[index][w];
    end
    for (int c = 0; c < BLOCK_COLS; c++) begin
      exp_bits[c] = keep_bits[index][c];
      pri_mem[c]  = '0;
    end
  endtask

  // Build the descriptor of an adaptive zone
  function automatic dsg_desc_t adaptive_desc(input int zone, input logic [3:0] tail,
                                              input int global_iter, input logic reload);
    dsg_desc_t desc;
    desc = '0;
    desc.zone_id = ZONE_IDX_W'(zone);
    desc.reload = reload;
    desc.target_g0 = 6'sd8;
    desc.target_g1 = 6'sd16;
    desc.target_g2 = 6'sd8;
    for (int j = 0; j < 8; j++) begin
      desc.det_level[j] = target_level(6'sd8, 6'sd16, 6'sd8, 3'(j));
    end
    desc.det_var_init = DET_VAR_W'(256);
    desc.det_mu_coef = 4'd4;
    desc.det_mu_level = 4'd6;
    desc.det_mu_var = 4'd11;
    desc.det_llr_scale = 4'd8;
    desc.det_np_enable = 1'b1;
    desc.det_level_adapt = 1'b1;
    desc.sm_tail = tail;
    desc.global_iter = ITER_W'(global_iter);
    return desc;
  endfunction

  // Run noisy sectors of adaptive zones and check reload, slot copies and cancel
  task automatic run_adaptive();
    logic [3:0] tail[3];
    for (int n = 0; n < 3; n++) begin
      tail[n] = 4'($urandom);
      make_sector(6'sd8, 6'sd16, 6'sd8, tail[n], 1'b0, 2);
      keep_sector(n);
    end
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    $display("tb_det: adaptive zone, sector A first pass after reset, unmarked");
    load_sector(0);
    run_desc(SLOT_IDX_W'(0), adaptive_desc(1, tail[0], 0, 1'b0), 0);
    check_bits("adaptive sector A");
    check_sums("adaptive sector A", 1'b1);
    keep_words(0);
    keep_set[0] = dut.u_set.pass_q;
    $display("tb_det: pass time %0d clocks with statistics applied", pass_cycles);
    // Expect every variance to move down from the seed towards the noise power
    for (int p = 0; p < int'(dsg_det_pkg::PATTERNS); p++) begin
      int value;
      value = int'(dut.u_set.run_q.variance[p]);
      if (value >= 256 || value < int'(dsg_det_pkg::VAR_MIN)) begin
        $error("tb_det: variance of pattern %0d is %0d after a pass at noise power 2", p, value);
        errors++;
      end
    end

    $display("tb_det: sector B first pass on the adapted set");
    load_sector(1);
    run_desc(SLOT_IDX_W'(1), adaptive_desc(1, tail[1], 0, 1'b0), 0);
    check_bits("adaptive sector B");
    check_sums("adaptive sector B", 1'b1);
    keep_words(1);
    keep_set[1] = dut.u_set.pass_q;
    if (keep_set[1] === keep_set[0]) begin
      $error("tb_det: the first pass of sector B ran on the seed set");
      errors++;
    end

    $display("tb_det: sector A later pass with zero priors");
    load_sector(0);
    run_desc(SLOT_IDX_W'(0), adaptive_desc(1, tail[0], 1, 1'b0), 0);
    check_sums("sector A later pass", 1'b0);
    expect_same("sector A later pass", 0);
    expect_set("sector A later pass", 0);

    $display("tb_det: sector C first pass of another zone, marked");
    load_sector(2);
    run_desc(SLOT_IDX_W'(2 % CFG.slots), adaptive_desc(2, tail[2], 0, 1'b1), 0);
    check_bits("adaptive sector C");
    check_sums("adaptive sector C", 1'b1);

    $display("tb_det: sector A first pass again, marked, reloaded from the zone");
    load_sector(0);
    run_desc(SLOT_IDX_W'(0), adaptive_desc(1, tail[0], 0, 1'b1), 0);
    check_sums("sector A reloaded", 1'b1);
    expect_same("sector A after the reload", 0);
    expect_set("sector A after the reload", 0);

    $display("tb_det: sector B first pass cancelled, then run whole");
    load_sector(1);
    run_desc(SLOT_IDX_W'(1), adaptive_desc(1, tail[1], 0, 1'b0), 100 + $urandom_range(
             PASS_LIMIT - 300));
    run_desc(SLOT_IDX_W'(1), adaptive_desc(1, tail[1], 0, 1'b0), 0);
    check_sums("sector B after the cancel", 1'b1);
    expect_same("sector B after the cancel", 1);
    expect_set("sector B after the cancel", 1);
  endtask

  // Run the passes of the model's runs
  task automatic run_runs(input string dir);
    string names[$];
    string name;
    int    fd;
    fd = $fopen({dir, "/runs.txt"}, "r");
    while ($fscanf(
        fd, "%s", name
    ) == 1) begin
      names.push_back(name);
    end
    $fclose(fd);
    if (names.size() == 0) begin
      $display("tb_det: runs.txt lists no run");
      $display("TEST FAILED");
      $fatal(1, "no runs");
    end
    foreach (names[n]) begin
      int pass_count = 0;
      int f[RUN_FIELDS];
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      repeat (2) @(posedge clk);
      fd = $fopen({dir, "/", names[n], ".run"}, "r");
      if (fd == 0) begin
        $display("tb_det: cannot open %s.run", names[n]);
        $display("TEST FAILED");
        $fatal(1, "bad run file");
      end
      forever begin
        dsg_desc_t desc;
        string     base;
        int        got;
        // Stop at the end of the file, then expect a whole line
        if ($fscanf(fd, "%d", f[0]) != 1) begin
          break;
        end
        got = 1;
        for (int i = 1; i < RUN_FIELDS; i++) begin
          if ($fscanf(fd, "%d", f[i]) == 1) begin
            got++;
          end
        end
        if (got != RUN_FIELDS) begin
          $display("tb_det: %s.run pass %0d has %0d fields", names[n], pass_count, got);
          $display("TEST FAILED");
          $fatal(1, "bad run line");
        end
        desc = '0;
        desc.target_g0 = TGT_W'(f[2]);
        desc.target_g1 = TGT_W'(f[3]);
        desc.target_g2 = TGT_W'(f[4]);
        desc.sm_tail = 4'(f[5]);
        desc.global_iter = ITER_W'(f[6]);
        desc.zone_id = ZONE_IDX_W'(f[7]);
        desc.reload = 1'(f[8]);
        for (int j = 0; j < 8; j++) begin
          desc.det_level[j] = EQ_W'(f[9+j]);
        end
        desc.det_var_init = DET_VAR_W'(f[17]);
        desc.det_mu_coef = SHIFT_W'(f[18]);
        desc.det_mu_level = SHIFT_W'(f[19]);
        desc.det_mu_var = SHIFT_W'(f[20]);
        desc.det_llr_scale = SHIFT_W'(f[21]);
        desc.det_np_enable = 1'(f[22]);
        desc.det_level_adapt = 1'(f[23]);
        base = $sformatf("%s/%s.%0d", dir, names[n], pass_count);
        $readmemh({base, ".smp"}, smp_mem);
        $readmemh({base, ".pri"}, pri_mem);
        $display("tb_det: run %s pass %0d, slot %0d, zone %0d reload %0d, global iteration %0d%s",
                 names[n], pass_count, f[0], f[7], f[8], f[6], (f[1] > 0) ? ", cancelled" : "");
        run_desc(SLOT_IDX_W'(f[0]), desc, f[1]);
        if (f[1] == 0) begin
          $readmemh({base, ".llr"}, exp_llr);
          $display("tb_det: run %s pass %0d time %0d clocks", names[n], pass_count, pass_cycles);
          check_llr($sformatf("%s pass %0d", names[n], pass_count));
          check_sums($sformatf("%s pass %0d", names[n], pass_count), 1'(f[24]));
        end
        pass_count++;
      end
      $fclose(fd);
      $display("tb_det: run %s done, %0d passes", names[n], pass_count);
    end
  endtask

  initial begin
    req = '0;
    if (!$value$plusargs("vec=%s", vec)) begin
      vec = "";
    end

    // Enter reset by a falling edge, so that a random start is cleared before the first clock
    #1ps;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    $display("tb_det: directed sectors, %0d engines", ENGINES);
    run_directed();
    $display("tb_det: adaptive sectors, %0d engines", ENGINES);
    run_adaptive();
    $display("tb_det: model vectors from %s, %0d engines", vec, ENGINES);
    run_vectors();
    repeat (4) @(posedge clk);
    $display("tb_det: best state checked %0d times, %0d of them with tied minima", best_checked,
             best_ties);
    if (best_checked == 0) begin
      $display("tb_det: best-state check never ran");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("tb_det: %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
