// Decoder unit testbench

`timescale 1ns / 1ps

module tb_ldpc;
  import dsg_pkg::*;
  import dsg_code_pkg::*;

  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned CASE_LIMIT = 20000;
  localparam int unsigned ITER_BUDGET = 650;
  localparam int unsigned RUN_BASE = 290;
  localparam int unsigned NAME_CHARS = 32;
  localparam int unsigned MODE_END_FINISH = 4;
  localparam int unsigned MODE_END_ABORT = 5;

  logic                              clk;
  logic                              rst_n;
  dsg_dec_req_t                      req;
  dsg_dec_rsp_t                      rsp;
  dsg_llr_rd_t                       chn_rd;
  logic            [ LLR_WORD_W-1:0] chn_data;
  logic                              chn_rd_q;
  logic            [ LLR_WORD_W-1:0] chn_word;
  dsg_llr_wr_t                       ext_wr;
  dsg_res_wr_t                       res_wr;

  // Slot and result stand-ins
  logic            [ LLR_WORD_W-1:0] chn_mem              [CODE_COLS];
  logic            [ LLR_WORD_W-1:0] ext_exp              [CODE_COLS];
  logic            [ LLR_WORD_W-1:0] ext_got              [CODE_COLS];
  logic            [ RES_WORD_W-1:0] res_exp              [INFO_COLS];
  logic            [ RES_WORD_W-1:0] res_got              [INFO_COLS];
  int unsigned                       ext_count            [CODE_COLS];
  int unsigned                       res_count            [INFO_COLS];

  // Run bookkeeping
  longint unsigned                   cycle;
  longint unsigned                   start_cycle;
  longint unsigned                   done_cycle;
  longint unsigned                   first_issue_cycle;
  longint unsigned                   first_wb_cycle;
  longint unsigned                   cancel_cycle;
  longint unsigned                   end_cancel_cycle;
  logic                              end_cancel_armed;
  int unsigned                       last_run_clocks;
  longint unsigned                   iter_end_cycle       [       16];
  int unsigned                       iter_ends;
  int unsigned                       writes;
  int unsigned                       next_ext_col;
  int unsigned                       next_res_col;
  int unsigned                       errors;
  logic                              run_open;
  logic                              done_seen;
  logic                              done_aborted;
  logic                              done_converged;
  logic            [     ITER_W-1:0] done_iters;
  logic                              cancel_sampled;
  logic                              quiet;
  logic                              wb_cancel_armed;
  int unsigned                       wb_cancel_at;
  int unsigned                       cancel_countdown;
  logic                              wb_read_cancel_armed;
  logic                              load_seen;
  logic            [ SLOT_IDX_W-1:0] run_slot;
  logic            [ENTRY_IDX_W-1:0] run_entry;
  int unsigned                       worst_iter;

  dsg_ldpc #(
      .CFG(DSG_LARGE)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (req),
      .rsp     (rsp),
      .chn_rd  (chn_rd),
      .chn_data(chn_data),
      .ext_wr  (ext_wr),
      .res_wr  (res_wr)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("tb_ldpc: watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Slot memory answers in the second clock after the request, from a register loaded in
  // the clock after it
  always @(posedge clk) begin
    chn_rd_q <= chn_rd.valid;
    if (chn_rd.valid) begin
      chn_word <= chn_mem[chn_rd.col];
    end
    if (chn_rd_q) begin
      chn_data <= chn_word;
    end
  end

  task automatic fail(input string text);
    errors++;
    $display("tb_ldpc: ERROR at cycle %0d: %s", cycle, text);
  endtask

  // Watch the ports of a run
  always @(posedge clk) begin
    if (rst_n && run_open) begin
      if (u_dut.issue && (first_issue_cycle == 0)) begin
        first_issue_cycle = cycle;
      end
      if (rsp.writeback && (first_wb_cycle == 0)) begin
        first_wb_cycle = cycle;
      end
      if (req.cancel && (cancel_cycle == 0)) begin
        cancel_cycle = cycle;
      end
      if (u_dut.iter_end && (iter_ends < 16)) begin
        iter_end_cycle[iter_ends] = cycle;
        iter_ends++;
      end
      if (chn_rd.valid && (chn_rd.slot != run_slot)) begin
        fail($sformatf("channel read of slot %0d, run owns %0d", chn_rd.slot, run_slot));
      end
      if (quiet && (chn_rd.valid || ext_wr.valid || res_wr.valid)) begin
        fail("memory request after cancel");
      end
      if (ext_wr.valid) begin
        if (!rsp.writeback) begin
          fail("extrinsic write without writeback");
        end
        if (ext_wr.slot != run_slot) begin
          fail($sformatf("extrinsic write to slot %0d", ext_wr.slot));
        end
        if (32'(ext_wr.col) != next_ext_col) begin
          fail($sformatf("extrinsic column %0d, expected %0d", ext_wr.col, next_ext_col));
        end else begin
          ext_got[ext_wr.col] = ext_wr.data;
          ext_count[ext_wr.col]++;
        end
        next_ext_col++;
        writes++;
      end
      if (res_wr.valid) begin
        if (res_wr.entry != run_entry) begin
          fail($sformatf("result write to entry %0d", res_wr.entry));
        end
        if ((32'(res_wr.addr) != next_res_col) || !ext_wr.valid ||
            (ext_wr.col != COL_IDX_W'(res_wr.addr))) begin
          fail($sformatf("result word %0d out of step", res_wr.addr));
        end else begin
          res_got[res_wr.addr] = res_wr.data;
          res_count[res_wr.addr]++;
        end
        next_res_col++;
      end
      if (rsp.writeback && !rsp.busy) begin
        fail("writeback without busy");
      end
      if (cancel_sampled && !rsp.done) begin
        fail("no done in the clock after cancel");
      end
      if (req.cancel && !rsp.writeback && rsp.busy && !rsp.done) begin
        cancel_sampled = 1'b1;
        quiet = 1'b1;
      end else begin
        cancel_sampled = 1'b0;
      end
      if (rsp.done) begin
        done_seen      = 1'b1;
        done_cycle     = cycle;
        done_aborted   = rsp.aborted;
        done_converged = rsp.converged;
        done_iters     = rsp.local_iters;
        run_open       = 1'b0;
        quiet          = 1'b0;
      end
    end
  end

  // Cancel in the clock of a chosen write-back write
  always @(negedge clk) begin
    req.cancel <= 1'b0;
    if (wb_cancel_armed && ext_wr.valid && (32'(ext_wr.col) == wb_cancel_at)) begin
      req.cancel      <= 1'b1;
      wb_cancel_armed <= 1'b0;
    end
    if (wb_read_cancel_armed && load_seen && chn_rd.valid && (chn_rd.col == '0)) begin
      req.cancel           <= 1'b1;
      wb_read_cancel_armed <= 1'b0;
    end
    if (chn_rd.valid && (32'(chn_rd.col) == CODE_COLS - 1)) begin
      load_seen <= 1'b1;
    end
    if (cancel_countdown == 1) begin
      req.cancel <= 1'b1;
    end
    if (end_cancel_armed && (cycle == end_cancel_cycle)) begin
      req.cancel       <= 1'b1;
      end_cancel_armed <= 1'b0;
    end
    if (cancel_countdown > 0) begin
      cancel_countdown <= cancel_countdown - 1;
    end
  end

  // Expect no convergence result from the write-back datapath in the first clocks
  // after a reset, because no run can reach write-back that early
  localparam int unsigned QUIET_AFTER_RESET = 8;

  int unsigned since_reset;
  int unsigned quiet_checks;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else if (since_reset < QUIET_AFTER_RESET) begin
      since_reset  <= since_reset + 1;
      quiet_checks <= quiet_checks + 1;
      if (u_dut.wb_conv_valid !== 1'b0) begin
        fail($sformatf("convergence strobe %0d clocks after reset", since_reset + 1));
      end
    end
  end

  // Track the two minima of every check beside the check-node units
  // The lowest position holding the smallest magnitude is the index, so a tie keeps the
  // earlier position.
  localparam int unsigned CNU_MIN_W = MSG_W - 1;
  localparam int unsigned CNU_IDX_W = 6;
  localparam int unsigned CNU_CMP_W = 1 + CNU_IDX_W + 2 * CNU_MIN_W;

  logic        [CIRC-1:0][CNU_CMP_W-1:0] cnu_expected;
  int                                    cnu_min1     [CIRC];
  int                                    cnu_min2     [CIRC];
  int                                    cnu_idx      [CIRC];
  logic                                  cnu_sign     [CIRC];
  logic                                  cnu_compare;
  int unsigned                           cnu_layers;
  int unsigned                           cnu_ties;

  initial begin
    quiet_checks = 0;
    cnu_compare  = 1'b0;
    cnu_layers   = 0;
    cnu_ties     = 0;
  end

  always @(posedge clk) begin
    if (cnu_compare && (u_dut.u_cnu.fin !== cnu_expected)) begin
      for (int i = 0; i < int'(CIRC); i++) begin
        if (u_dut.u_cnu.fin[i] !== cnu_expected[i]) begin
          fail($sformatf(
               "check-node minima of check %0d are %h, expected %h",
               i,
               u_dut.u_cnu.fin[i],
               cnu_expected[i]
               ));
          break;
        end
      end
    end
    cnu_compare <= 1'b0;
    if (rst_n && u_dut.u_cnu.in_valid) begin
      for (int i = 0; i < int'(CIRC); i++) begin
        int mag;
        int pos;
        mag = int'(u_dut.u_cnu.in_mag[i]);
        pos = int'(u_dut.u_cnu.in_pos);
        if (u_dut.u_cnu.in_first) begin
          cnu_min1[i] = mag;
          cnu_min2[i] = (1 << CNU_MIN_W) - 1;
          cnu_idx[i]  = pos;
          cnu_sign[i] = u_dut.u_cnu.in_sign[i];
        end else begin
          cnu_sign[i] = cnu_sign[i] ^ u_dut.u_cnu.in_sign[i];
          if (mag < cnu_min1[i] || (mag == cnu_min1[i] && pos < cnu_idx[i])) begin
            cnu_min2[i] = cnu_min1[i];
            cnu_min1[i] = mag;
            cnu_idx[i]  = pos;
          end else if (mag < cnu_min2[i]) begin
            cnu_min2[i] = mag;
          end
          if (mag == cnu_min1[i] && pos != cnu_idx[i]) begin
            cnu_ties++;
          end
        end
        cnu_expected[i] <= {
          cnu_sign[i], CNU_IDX_W'(cnu_idx[i]), CNU_MIN_W'(cnu_min2[i]), CNU_MIN_W'(cnu_min1[i])
        };
      end
      if (u_dut.u_cnu.in_last) begin
        cnu_compare <= 1'b1;
        cnu_layers++;
      end
    end
  end

  task automatic reset_dut();
    // Enter reset by a falling edge, so that a random start is cleared before the first clock
    rst_n = 1'b1;
    #1ps;
    rst_n     = 1'b0;
    req.start = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Run one case and check it against the model's expectations
  task automatic clear_run();
    for (int c = 0; c < CODE_COLS; c++) begin
      ext_count[c] = 0;
      ext_got[c]   = '0;
    end
    for (int c = 0; c < INFO_COLS; c++) begin
      res_count[c] = 0;
      res_got[c]   = '0;
    end
    first_issue_cycle = 0;
    first_wb_cycle    = 0;
    cancel_cycle      = 0;
    iter_ends         = 0;
    writes            = 0;
    next_ext_col      = 0;
    next_res_col      = 0;
    done_seen         = 1'b0;
    cancel_sampled    = 1'b0;
    quiet             = 1'b0;
  endtask

  // Run one case and check it against the model's expectations
  task automatic run_case(input string dir, input string name, input int unsigned iter_local,
                          input int unsigned offset, input int unsigned mode,
                          input int unsigned cancel_at, input int unsigned exp_iters,
                          input int unsigned exp_converged, input int unsigned reset_at = 0,
                          input int unsigned ref_clocks = 0);
    int unsigned errors_at_start;
    int unsigned run_clocks;
    int unsigned last;
    int unsigned bad_ext;
    int unsigned bad_res;
    errors_at_start = errors;
    $readmemh({dir, "/", name, ".chn"}, chn_mem);
    $readmemh({dir, "/", name, ".ext"}, ext_exp);
    $readmemh({dir, "/", name, ".res"}, res_exp);
    clear_run();
    run_slot  = SLOT_IDX_W'($urandom);
    run_entry = ENTRY_IDX_W'($urandom);

    // Start the run with random descriptor fields around the ones under test
    wait (!rsp.busy);
    @(negedge clk);
    req.desc             = dsg_desc_t'({$urandom, $urandom, $urandom, $urandom});
    req.desc.iter_local  = ITER_W'(iter_local);
    req.desc.ldpc_offset = 3'(offset);
    req.slot             = run_slot;
    req.entry            = run_entry;
    req.start            = 1'b1;
    run_open             = 1'b1;
    start_cycle          = cycle + 1;
    wb_cancel_armed      = (mode == 2);
    wb_cancel_at         = cancel_at;
    cancel_countdown     = (mode == 1) ? cancel_at : 0;
    wb_read_cancel_armed = (mode == 3);
    end_cancel_armed     = (mode == MODE_END_FINISH) || (mode == MODE_END_ABORT);
    end_cancel_cycle     = start_cycle + ref_clocks - cancel_at;
    load_seen            = 1'b0;
    @(negedge clk);
    req.start = 1'b0;

    // Reset in mid-run, then start again in the first clock after the reset
    if (reset_at != 0) begin
      repeat (reset_at) @(negedge clk);
      rst_n    = 1'b0;
      run_open = 1'b0;
      repeat (3) @(negedge clk);
      if (rsp.busy || rsp.done || chn_rd.valid || ext_wr.valid || res_wr.valid) begin
        fail("decoder active in reset");
      end
      clear_run();
      rst_n       = 1'b1;
      req.start   = 1'b1;
      run_open    = 1'b1;
      start_cycle = cycle + 1;
      @(negedge clk);
      req.start = 1'b0;
      $display("tb_ldpc: case %s reset %0d clocks after start and started again", name, reset_at);
    end

    // Wait for the end of the run
    while (!done_seen) begin
      @(posedge clk);
      if (cycle - start_cycle > CASE_LIMIT) begin
        fail($sformatf("case %s: no done after %0d clocks", name, CASE_LIMIT));
        break;
      end
    end
    @(negedge clk);
    run_clocks      = 32'(done_cycle - start_cycle);
    last_run_clocks = run_clocks;

    // Check the place of a cancel timed from the end of the uncancelled run
    if ((mode == MODE_END_FINISH) || (mode == MODE_END_ABORT)) begin
      if ((cancel_cycle == 0) || (start_cycle + ref_clocks - cancel_cycle != cancel_at)) begin
        fail($sformatf("case %s: cancel not placed %0d clocks before done", name, cancel_at));
      end
    end

    // A cancel that the model lets abort the run ends it in the next clock, without a write
    if (mode == MODE_END_ABORT) begin
      if (!done_aborted) begin
        fail($sformatf("case %s: cancel %0d clocks before done did not abort", name, cancel_at));
      end
      if (done_cycle != cancel_cycle + 1) begin
        fail($sformatf(
             "case %s: done %0d clocks after the cancel", name, 32'(done_cycle - cancel_cycle)));
      end
      if (writes != 0) begin
        fail($sformatf("case %s: %0d writes in an aborted run", name, writes));
      end
      $display(
          "tb_ldpc: case %s cancelled %0d clocks before done: aborted, done %0d clocks after start, %0d writes, %0d errors",
          name, cancel_at, run_clocks, writes, errors - errors_at_start);
      return;
    end

    // A cancel that the model lets the run outlast changes nothing
    if ((mode == MODE_END_FINISH) && (run_clocks != ref_clocks)) begin
      fail($sformatf(
           "case %s: run took %0d clocks with the cancel, %0d without", name, run_clocks, ref_clocks
           ));
    end

    if ((mode == 1) || (mode == 3)) begin
      if (!done_aborted) begin
        fail($sformatf("case %s: cancel at %0d did not abort", name, cancel_at));
      end
      if (writes != 0) begin
        fail($sformatf("case %s: %0d writes in a cancelled run", name, writes));
      end
      $display("tb_ldpc: case %s cancelled, done %0d clocks after start, %0d writes, %0d errors",
               name, run_clocks, writes, errors - errors_at_start);
      return;
    end

    // Compare results
    if (done_aborted) begin
      fail($sformatf("case %s: run aborted", name));
    end
    if (32'(done_iters) != exp_iters) begin
      fail($sformatf("case %s: %0d local iterations, model %0d", name, done_iters, exp_iters));
    end
    if (32'(done_converged) != exp_converged) begin
      fail($sformatf("case %s: converged %0d, model %0d", name, done_converged, exp_converged));
    end
    bad_ext = 0;
    bad_res = 0;
    for (int c = 0; c < CODE_COLS; c++) begin
      if ((ext_count[c] != 1) || (ext_got[c] !== ext_exp[c])) begin
        if (bad_ext < 4) begin
          fail($sformatf(
               "case %s: extrinsic column %0d written %0d times or wrong", name, c, ext_count[c]));
        end
        bad_ext++;
      end
    end
    for (int c = 0; c < INFO_COLS; c++) begin
      if ((res_count[c] != 1) || (res_got[c] !== res_exp[c])) begin
        if (bad_res < 4) begin
          fail($sformatf(
               "case %s: result word %0d written %0d times or wrong", name, c, res_count[c]));
        end
        bad_res++;
      end
    end

    // Report the cycle counts against the budgets
    last = 32'(first_issue_cycle - 1);
    for (int n = 0; n < iter_ends; n++) begin
      int unsigned length;
      length = 32'(iter_end_cycle[n] - last);
      last   = 32'(iter_end_cycle[n]);
      if (length > worst_iter) begin
        worst_iter = length;
      end
      if (length > ITER_BUDGET) begin
        fail($sformatf("case %s: iteration %0d took %0d clocks", name, n + 1, length));
      end
    end
    if (run_clocks > RUN_BASE + ITER_BUDGET * 32'(done_iters)) begin
      fail($sformatf("case %s: run took %0d clocks", name, run_clocks));
    end
    $display("tb_ldpc: case %s limit %0d offset %0d: %0d iterations, converged %0d", name,
             iter_local, offset, done_iters, done_converged);
    $display("tb_ldpc: case %s run %0d clocks (budget %0d), %0d stall clocks, %0d errors", name,
             run_clocks, RUN_BASE + ITER_BUDGET * 32'(done_iters), u_dut.u_issue.stall_clocks,
             errors - errors_at_start);
    if (iter_ends > 0) begin
      $display("tb_ldpc: case %s first iteration %0d clocks (budget %0d), load %0d, write-back %0d",
               name, 32'(iter_end_cycle[0] - first_issue_cycle + 1), ITER_BUDGET,
               32'(first_issue_cycle - start_cycle), 32'(done_cycle - iter_end_cycle[iter_ends-1]));
    end
    $display("tb_ldpc: case %s rsp.writeback rises %0d clocks before rsp.done", name,
             32'(done_cycle - first_wb_cycle));
    if (mode == MODE_END_FINISH) begin
      $display("tb_ldpc: case %s cancelled %0d clocks before done: finished", name, cancel_at);
    end
  endtask

  // Read the case list and run every case
  initial begin
    string dir;
    string path;
    int fd;
    int fields;
    int unsigned cases;
    logic [8*NAME_CHARS-1:0] name_bits;
    int unsigned iter_local;
    int unsigned offset;
    int unsigned mode;
    int unsigned cancel_at;
    int unsigned exp_iters;
    int unsigned exp_converged;
    string first_name;
    int unsigned first_fields[4];

    cycle                = 0;
    errors               = 0;
    run_open             = 1'b0;
    worst_iter           = 0;
    req                  = '0;
    wb_cancel_armed      = 1'b0;
    cancel_countdown     = 0;
    wb_read_cancel_armed = 1'b0;
    end_cancel_armed     = 1'b0;
    load_seen            = 1'b0;
    if (!$value$plusargs("vec=%s", dir)) begin
      $display("tb_ldpc: no +vec=DIR given");
      $display("TEST FAILED");
      $fatal(1, "no vectors");
    end
    path = {dir, "/cases.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("tb_ldpc: cannot open %s", path);
      $display("TEST FAILED");
      $fatal(1, "no case list");
    end
    reset_dut();

    cases = 0;
    while (!$feof(
        fd
    )) begin
      string name;
      fields = $fscanf(
          fd,
          "%s %d %d %d %d %d %d\n",
          name_bits,
          iter_local,
          offset,
          mode,
          cancel_at,
          exp_iters,
          exp_converged
      );
      if (fields <= 0) begin
        break;
      end
      if (fields != 7) begin
        fail($sformatf("case line %0d has %0d fields", cases + 1, fields));
        break;
      end
      name = $sformatf("%0s", name_bits);
      if (cases == 0) begin
        first_name   = name;
        first_fields = '{iter_local, offset, exp_iters, exp_converged};
      end
      // Run a case cancelled near its end once without the cancel, to time its done
      if ((mode == MODE_END_FINISH) || (mode == MODE_END_ABORT)) begin
        $display("tb_ldpc: case %s without cancel", name);
        run_case(dir, name, iter_local, offset, 0, 0, exp_iters, exp_converged);
      end
      $display("tb_ldpc: case %s", name);
      run_case(dir, name, iter_local, offset, mode, cancel_at, exp_iters, exp_converged, 0,
               last_run_clocks);
      cases++;

      // Run a cancelled case again to show that nothing of it is left behind
      if (mode == 1) begin
        $display("tb_ldpc: case %s again without cancel", name);
        run_case(dir, name, iter_local, offset, 0, 0, exp_iters, exp_converged);
      end
    end
    $fclose(fd);

    // Cancel the first case in the clock of its first write-back read
    if (cases > 0) begin
      $display("tb_ldpc: case %s cancelled at its first write-back read", first_name);
      run_case(dir, first_name, first_fields[0], first_fields[1], 3, 0, first_fields[2],
               first_fields[3]);
    end

    // Reset the decoder in the middle of the first case's run
    if (cases > 0) begin
      $display("tb_ldpc: case %s with a reset in mid-run", first_name);
      run_case(dir, first_name, first_fields[0], first_fields[1], 0, 0, first_fields[2],
               first_fields[3], 400);
    end

    if (cases == 0) begin
      fail("no case ran");
    end
    $display("tb_ldpc: check-node minima checked on %0d layers, %0d ties", cnu_layers, cnu_ties);
    if (cnu_layers == 0) begin
      fail("check-node minima never checked");
    end
    if (quiet_checks == 0) begin
      fail("no clock after reset was checked");
    end
    $display("tb_ldpc: %0d cases, longest iteration %0d clocks against %0d", cases, worst_iter,
             ITER_BUDGET);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("tb_ldpc: %0d errors", errors);
      $display("TEST FAILED");
      $error("tb_ldpc failed");
    end
    $finish;
  end

endmodule
