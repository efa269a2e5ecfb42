// Layered min-sum LDPC decoder

module dsg_ldpc
  import dsg_pkg::*;
  import dsg_code_pkg::*;
  import dsg_ldpc_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE,
    parameter type req_t = dsg_dec_req_t,
    parameter type rsp_t = dsg_dec_rsp_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  req_t                         req,
    output rsp_t                         rsp,
    output dsg_llr_rd_t                  chn_rd,
    input  logic        [LLR_WORD_W-1:0] chn_data,
    output dsg_llr_wr_t                  ext_wr,
    output dsg_res_wr_t                  res_wr
);

  localparam int unsigned MIN_W = MSG_W - 1;
  localparam int unsigned CMP_W = 1 + IDX_W + 2 * MIN_W;
  localparam int unsigned APP_WORD_W = CIRC * APP_W;
  localparam int unsigned Q_WORD_W = CIRC * (APP_W + 1);
  localparam int unsigned Q_ADDR_W = $clog2(CODE_LAYER_MAX);
  localparam int unsigned CMP_BANKS = 2;
  localparam int unsigned CMP_DEPTH = CODE_ROWS / CMP_BANKS;
  localparam int unsigned CMP_ADDR_W = $clog2(CMP_DEPTH);
  localparam int unsigned SIGN_BANK_W = $clog2(SIGN_BANKS);
  localparam int unsigned SIGN_ADDR_W = $clog2(SIGN_BANK_DEPTH);

  typedef logic [CIRC-1:0][APP_W-1:0] app_word_t;
  typedef logic [CIRC-1:0][CMP_W-1:0] cmp_word_t;

  // Run state
  state_e                                 state;
  logic      [ SLOT_IDX_W-1:0]            run_slot;
  logic      [ENTRY_IDX_W-1:0]            run_entry;
  logic      [            2:0]            run_offset;
  logic      [     ITER_W-1:0]            run_limit;
  logic      [     ITER_W-1:0]            iters;
  logic                                   run_aborted;
  logic                                   run_converged;
  logic                                   wb_started;
  logic                                   flush;
  logic                                   abort;

  // Load
  logic      [  COL_IDX_W-1:0]            load_col;
  logic                                   load_rd;
  logic                                   load1_valid;
  logic      [  COL_IDX_W-1:0]            load1_col;
  logic                                   load2_valid;
  logic      [  COL_IDX_W-1:0]            load2_col;
  logic                                   load3_valid;
  logic      [  COL_IDX_W-1:0]            load3_col;
  logic      [ APP_BANK_W-1:0]            load3_bank;
  logic      [ APP_ADDR_W-1:0]            load3_addr;
  app_word_t                              load3_data;

  // Issue
  logic      [     EDGE_W-1:0]            issue_edge;
  sched_t                                 cand;
  logic      [    LAYER_W-1:0]            issue_layer;
  logic      [      IDX_W-1:0]            issue_pos;
  logic      [   Q_BANK_W-1:0]            issue_qbank;
  logic                                   cand_last;
  logic                                   issue;
  logic      [  CODE_COLS-1:0]            pending;

  // Read side
  rd_ctl_t                                rd1;
  rd_ctl_t                                rd2;
  rd_ctl_t                                rd3;
  rd_ctl_t                                rd4;
  rd_ctl_t                                rd5;
  app_word_t                              rd4_q;
  logic      [       CIRC-1:0]            rd4_decision;
  logic      [       CIRC-1:0][MIN_W-1:0] rd5_mag;
  logic      [       CIRC-1:0]            rd5_sign;
  logic      [       CIRC-1:0]            parity;
  logic      [       CIRC-1:0]            parity_next;
  logic                                   unsatisfied;

  // Finished layers
  logic                                   fin_valid;
  cmp_word_t                              fin;
  cmp_word_t                              fin_off;
  logic                                   fin_held;
  logic                                   fin_pending;
  logic      [    LAYER_W-1:0]            fin_layer;
  logic      [   Q_BANK_W-1:0]            fin_qbank;
  logic      [     EDGE_W-1:0]            fin_base;

  // Write side
  logic                                   wr_busy;
  logic      [    LAYER_W-1:0]            wr_layer;
  logic      [   Q_BANK_W-1:0]            wr_qbank;
  logic      [      IDX_W-1:0]            wr_pos;
  logic      [      IDX_W-1:0]            wr_len;
  logic                                   wr_last;
  logic                                   wr_take;
  logic      [     EDGE_W-1:0]            wr_edge;
  wr_ctl_t                                wr1;
  wr_ctl_t                                wr2;
  wr_ctl_t                                wr3;
  wr_ctl_t                                wr4;
  logic      [   Q_WORD_W-1:0]            q_rd_data;
  logic      [       CIRC-1:0]            wr2_sign;
  sched_t                                 wr_sched;
  logic      [       CIRC-1:0]            wr3_diff;
  app_word_t                              wr4_app;
  logic                                   changed;
  logic                                   iter_end;
  logic                                   iter_stop;
  logic      [     ITER_W-1:0]            iters_next;

  // Memory ports
  logic                                   app_rd_valid;
  logic      [ APP_BANK_W-1:0]            app_rd_bank;
  logic      [ APP_ADDR_W-1:0]            app_rd_addr;
  logic      [ APP_WORD_W-1:0]            app_rd_data;
  logic                                   app_wr_valid;
  logic      [ APP_BANK_W-1:0]            app_wr_bank;
  logic      [ APP_ADDR_W-1:0]            app_wr_addr;
  logic      [ APP_WORD_W-1:0]            app_wr_data;
  logic      [       CIRC-1:0]            sign_rd_data;
  logic      [ CMP_W*CIRC-1:0]            cmp_rd_data;

  // Write-back
  logic      [  COL_IDX_W-1:0]            wb_col;
  logic                                   wb_rd;
  logic                                   wb1_valid;
  logic      [  COL_IDX_W-1:0]            wb1_col;
  logic                                   wb2_valid;
  logic      [  COL_IDX_W-1:0]            wb2_col;
  logic                                   wb_out_valid;
  logic      [  COL_IDX_W-1:0]            wb_out_col;
  logic      [       CIRC-1:0][LLR_W-1:0] wb_out_ext;
  logic      [       CIRC-1:0]            wb_out_decision;
  logic                                   wb_conv_valid;
  logic                                   wb_converged;

  // Register the start and its fields, so that the run's flush and load start from flops
  logic                                   start_q;
  logic      [ SLOT_IDX_W-1:0]            start_slot_q;
  logic      [ENTRY_IDX_W-1:0]            start_entry_q;
  logic      [            2:0]            start_offset_q;
  logic      [     ITER_W-1:0]            start_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= req.start && (state == ST_IDLE) && !start_q;
    end
  end

  always_ff @(posedge clk) begin
    if (req.start) begin
      start_slot_q   <= req.slot;
      start_entry_q  <= req.entry;
      start_offset_q <= req.desc.ldpc_offset;
      start_limit_q  <= (req.desc.iter_local == '0) ? ITER_W'(1) : req.desc.iter_local;
    end
  end

  // Start and cancel, which ends a run also in the clock of its registered start
  assign abort = req.cancel && !rsp.writeback &&
      ((state == ST_LOAD) || (state == ST_ITER) || (state == ST_WB) || start_q);
  assign flush = abort || start_q;

  // Run state machine
  assign iters_next = iters + 1'b1;
  assign iter_end = wr4.valid && wr4.last && (32'(wr4.layer) == CODE_ROWS - 1);
  assign iter_stop = (iters_next == run_limit) || (!unsatisfied && !changed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      run_slot      <= '0;
      run_entry     <= '0;
      run_offset    <= '0;
      run_limit     <= '0;
      iters         <= '0;
      run_aborted   <= 1'b0;
      run_converged <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start_q) begin
            state         <= abort ? ST_DONE : ST_LOAD;
            run_slot      <= start_slot_q;
            run_entry     <= start_entry_q;
            run_offset    <= start_offset_q;
            run_limit     <= start_limit_q;
            iters         <= '0;
            run_aborted   <= abort;
            run_converged <= 1'b0;
          end
        end
        ST_LOAD: begin
          if (abort) begin
            state       <= ST_DONE;
            run_aborted <= 1'b1;
          end else if (load3_valid && (32'(load3_col) == CODE_COLS - 1)) begin
            state <= ST_ITER;
          end
        end
        ST_ITER: begin
          if (abort) begin
            state       <= ST_DONE;
            run_aborted <= 1'b1;
          end else if (iter_end) begin
            iters <= iters_next;
            if (iter_stop) begin
              state <= ST_WB;
            end
          end
        end
        ST_WB: begin
          if (abort) begin
            state       <= ST_DONE;
            run_aborted <= 1'b1;
          end else if (wb_conv_valid) begin
            state         <= ST_DONE;
            run_converged <= wb_converged;
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // Load the channel LLRs as APP values
  assign load_rd = (state == ST_LOAD) && (32'(load_col) < CODE_COLS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_col    <= '0;
      load1_valid <= 1'b0;
      load1_col   <= '0;
      load2_valid <= 1'b0;
      load2_col   <= '0;
      load3_valid <= 1'b0;
      load3_col   <= '0;
    end else if (flush) begin
      load_col    <= '0;
      load1_valid <= 1'b0;
      load2_valid <= 1'b0;
      load3_valid <= 1'b0;
    end else begin
      if (load_rd) begin
        load_col <= load_col + 1'b1;
      end
      load1_valid <= load_rd;
      load1_col   <= load_col;
      load2_valid <= load1_valid;
      load2_col   <= load1_col;
      load3_valid <= load2_valid;
      load3_col   <= load2_col;
    end
  end

  // Capture the channel word, which arrives in the second clock after its read
  always_ff @(posedge clk) begin
    if (load2_valid) begin
      load3_bank <= APP_BANK_W'(APP_BANK[table_col(load2_col)]);
      load3_addr <= APP_ADDR_W'(APP_ADDR[table_col(load2_col)]);
      for (int i = 0; i < CIRC; i++) begin
        load3_data[i] <= APP_W'($signed(chn_data[i*LLR_W+:LLR_W]));
      end
    end
  end

  // Issue order and scoreboard
  dsg_ldpc_issue u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .state      (state),
      .flush      (flush),
      .iter_end   (iter_end),
      .wr_valid   (wr4.valid),
      .wr_col     (wr4.col),
      .wr_bank    (wr4.bank),
      .cand       (cand),
      .cand_last  (cand_last),
      .issue      (issue),
      .issue_edge (issue_edge),
      .issue_layer(issue_layer),
      .issue_pos  (issue_pos),
      .issue_qbank(issue_qbank),
      .pending    (pending)
  );

  // Read-side pipeline control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd1 <= '0;
      rd2 <= '0;
      rd3 <= '0;
      rd4 <= '0;
      rd5 <= '0;
    end else if (flush) begin
      rd1 <= '0;
      rd2 <= '0;
      rd3 <= '0;
      rd4 <= '0;
      rd5 <= '0;
    end else begin
      rd1 <= '{
          valid: issue,
          col: cand.col,
          shift: cand.shift,
          layer: issue_layer,
          pos: issue_pos,
          last: cand_last,
          edge_index: issue_edge,
          qbank: issue_qbank,
          zero: (iters == '0)
      };
      rd2 <= rd1;
      rd3 <= rd2;
      rd4 <= rd3;
      rd5 <= rd4;
    end
  end

  // Rotate, subtract the old messages and clip
  dsg_ldpc_qcalc #(
      .MIN_W(MIN_W),
      .IDX_W(IDX_W)
  ) u_qcalc (
      .clk            (clk),
      .rst_n          (rst_n),
      .stage1_valid   (rd1.valid),
      .stage1_first   (rd1.pos == '0),
      .stage1_shift   (rd1.shift),
      .app_data       (app_rd_data),
      .sign_data      (sign_rd_data),
      .cmp_data       (cmp_rd_data),
      .stage2_pos     (rd2.pos),
      .stage2_zero    (rd2.zero),
      .stage3_valid   (rd3.valid),
      .stage4_q       (rd4_q),
      .stage4_decision(rd4_decision),
      .stage5_mag     (rd5_mag),
      .stage5_sign    (rd5_sign)
  );

  // Check each layer against the decisions as read
  assign parity_next = (rd4.pos == '0) ? rd4_decision : (parity ^ rd4_decision);

  always_ff @(posedge clk) begin
    if (rd4.valid) begin
      parity <= parity_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsatisfied <= 1'b0;
    end else if (flush || iter_end) begin
      unsatisfied <= 1'b0;
    end else if (rd4.valid && rd4.last && (|parity_next)) begin
      unsatisfied <= 1'b1;
    end
  end

  // Track the two minima of each check
  dsg_ldpc_cnu #(
      .MIN_W(MIN_W),
      .IDX_W(IDX_W)
  ) u_cnu (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (rd5.valid),
      .in_first (rd5.pos == '0),
      .in_last  (rd5.last),
      .in_pos   (rd5.pos),
      .in_mag   (rd5_mag),
      .in_sign  (rd5_sign),
      .fin_valid(fin_valid),
      .fin      (fin)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_layer <= '0;
      fin_qbank <= '0;
      fin_base  <= '0;
    end else if (rd5.valid && rd5.last) begin
      fin_layer <= rd5.layer;
      fin_qbank <= rd5.qbank;
      fin_base  <= rd5.edge_index - EDGE_W'(rd5.pos);
    end
  end

  // Take the offset off both minima once per layer
  always_comb begin
    for (int i = 0; i < CIRC; i++) begin
      logic [MIN_W-1:0] min1;
      logic [MIN_W-1:0] min2;
      logic [IDX_W-1:0] idx;
      logic             total_sign;
      {total_sign, idx, min2, min1} = fin[i];
      min1 = (min1 > MIN_W'(run_offset)) ? min1 - MIN_W'(run_offset) : '0;
      min2 = (min2 > MIN_W'(run_offset)) ? min2 - MIN_W'(run_offset) : '0;
      fin_off[i] = {total_sign, idx, min2, min1};
    end
  end

  // Queue one finished layer for the write side
  assign fin_pending = fin_valid || fin_held;
  assign wr_last = wr_busy && (wr_pos == wr_len - 1'b1);
  assign wr_take = fin_pending && (!wr_busy || wr_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_held <= 1'b0;
      wr_busy  <= 1'b0;
      wr_layer <= '0;
      wr_qbank <= '0;
      wr_edge  <= '0;
      wr_pos   <= '0;
      wr_len   <= '0;
    end else if (flush) begin
      fin_held <= 1'b0;
      wr_busy  <= 1'b0;
      wr_pos   <= '0;
    end else begin
      fin_held <= fin_pending && !wr_take;
      if (wr_take) begin
        wr_busy  <= 1'b1;
        wr_layer <= fin_layer;
        wr_qbank <= fin_qbank;
        wr_edge  <= fin_base;
        wr_pos   <= '0;
        wr_len   <= IDX_W'(LAYER_LEN[fin_layer]);
      end else if (wr_last) begin
        wr_busy <= 1'b0;
      end else if (wr_busy) begin
        wr_pos  <= wr_pos + 1'b1;
        wr_edge <= wr_edge + 1'b1;
      end
    end
  end

  // Write-side pipeline control
  assign wr_sched = sched_entry(wr_edge);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr1 <= '0;
      wr2 <= '0;
      wr3 <= '0;
      wr4 <= '0;
    end else if (flush) begin
      wr1 <= '0;
      wr2 <= '0;
      wr3 <= '0;
      wr4 <= '0;
    end else begin
      wr1 <= '{
          valid: wr_busy,
          col: wr_sched.col,
          back_shift: -wr_sched.shift,
          bank: wr_sched.bank,
          addr: wr_sched.addr,
          layer: wr_layer,
          pos: wr_pos,
          last: wr_last
      };
      wr2 <= wr1;
      wr3 <= wr2;
      wr4 <= wr3;
    end
  end

  // Add the new messages and rotate back
  dsg_ldpc_update #(
      .MIN_W(MIN_W),
      .IDX_W(IDX_W)
  ) u_update (
      .clk              (clk),
      .rst_n            (rst_n),
      .load_msg         (wr_busy && (wr_pos == '0)),
      .fin              (fin_off),
      .stage1_q_word    (q_rd_data),
      .stage1_pos       (wr1.pos),
      .stage2_valid     (wr2.valid),
      .stage3_back_shift(wr3.back_shift),
      .stage2_sign      (wr2_sign),
      .stage3_diff      (wr3_diff),
      .stage4_app       (wr4_app)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      changed <= 1'b0;
    end else if (flush || iter_end) begin
      changed <= 1'b0;
    end else if (wr3.valid && (|wr3_diff)) begin
      changed <= 1'b1;
    end
  end

  // APP memory ports
  always_comb begin
    app_rd_valid = 1'b0;
    app_rd_bank  = cand.bank;
    app_rd_addr  = cand.addr;
    if (issue) begin
      app_rd_valid = 1'b1;
    end else if (wb1_valid) begin
      app_rd_valid = 1'b1;
      app_rd_bank  = APP_BANK_W'(APP_BANK[table_col(wb1_col)]);
      app_rd_addr  = APP_ADDR_W'(APP_ADDR[table_col(wb1_col)]);
    end
    if (load3_valid) begin
      app_wr_valid = 1'b1;
      app_wr_bank  = load3_bank;
      app_wr_addr  = load3_addr;
      app_wr_data  = load3_data;
    end else begin
      app_wr_valid = wr4.valid;
      app_wr_bank  = wr4.bank;
      app_wr_addr  = wr4.addr;
      app_wr_data  = wr4_app;
    end
  end

  dsg_ldpc_bank_ram #(
      .WIDTH(APP_WORD_W),
      .DEPTH(APP_BANK_DEPTH),
      .BANKS(APP_BANKS)
  ) u_app (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_valid(app_rd_valid),
      .rd_bank (app_rd_bank),
      .rd_addr (app_rd_addr),
      .rd_data (app_rd_data),
      .wr_valid(app_wr_valid),
      .wr_bank (app_wr_bank),
      .wr_addr (app_wr_addr),
      .wr_data (app_wr_data)
  );

  // Q values and decisions as read, one bank per layer in turn
  dsg_ldpc_bank_ram #(
      .WIDTH(Q_WORD_W),
      .DEPTH(CODE_LAYER_MAX),
      .BANKS(Q_BANKS)
  ) u_q (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_valid(wr_busy),
      .rd_bank (wr_qbank),
      .rd_addr (Q_ADDR_W'(wr_pos)),
      .rd_data (q_rd_data),
      .wr_valid(rd4.valid),
      .wr_bank (rd4.qbank),
      .wr_addr (Q_ADDR_W'(rd4.pos)),
      .wr_data ({rd4_decision, rd4_q})
  );

  // Edge signs, one bank per layer modulo four
  dsg_ldpc_bank_ram #(
      .WIDTH(CIRC),
      .DEPTH(SIGN_BANK_DEPTH),
      .BANKS(SIGN_BANKS)
  ) u_sign (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_valid(issue && (iters != '0)),
      .rd_bank (SIGN_BANK_W'(issue_layer)),
      .rd_addr (SIGN_ADDR_W'(SIGN_BASE[issue_layer] + 32'(issue_pos))),
      .rd_data (sign_rd_data),
      .wr_valid(wr2.valid),
      .wr_bank (SIGN_BANK_W'(wr2.layer)),
      .wr_addr (SIGN_ADDR_W'(SIGN_BASE[wr2.layer] + 32'(wr2.pos))),
      .wr_data (wr2_sign)
  );

  // Compressed messages, one bank per layer modulo two
  dsg_ldpc_bank_ram #(
      .WIDTH(CMP_W * CIRC),
      .DEPTH(CMP_DEPTH),
      .BANKS(CMP_BANKS)
  ) u_cmp (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_valid(issue && (issue_pos == '0) && (iters != '0)),
      .rd_bank (issue_layer[0]),
      .rd_addr (CMP_ADDR_W'(issue_layer >> 1)),
      .rd_data (cmp_rd_data),
      .wr_valid(fin_valid),
      .wr_bank (fin_layer[0]),
      .wr_addr (CMP_ADDR_W'(fin_layer >> 1)),
      .wr_data (fin_off)
  );

  // Write-back reads
  // Read each APP column one clock after its channel column, so that both words arrive in the
  // same clock and neither needs a 2,048-bit holding register.
  assign wb_rd = (state == ST_WB) && (32'(wb_col) < CODE_COLS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_col     <= '0;
      wb1_valid  <= 1'b0;
      wb1_col    <= '0;
      wb2_valid  <= 1'b0;
      wb2_col    <= '0;
      wb_started <= 1'b0;
    end else if (flush || (state == ST_DONE)) begin
      wb_col     <= '0;
      wb1_valid  <= 1'b0;
      wb2_valid  <= 1'b0;
      wb_started <= 1'b0;
    end else begin
      if (wb_rd) begin
        wb_col <= wb_col + 1'b1;
      end
      wb1_valid <= wb_rd;
      wb1_col   <= wb_col;
      wb2_valid <= wb1_valid;
      wb2_col   <= wb1_col;
      if (wb_out_valid) begin
        wb_started <= 1'b1;
      end
    end
  end

  dsg_ldpc_wb u_wb (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (wb2_valid),
      .in_col      (wb2_col),
      .in_app      (app_rd_data),
      .in_chn      (chn_data),
      .out_valid   (wb_out_valid),
      .out_col     (wb_out_col),
      .out_ext     (wb_out_ext),
      .out_decision(wb_out_decision),
      .conv_valid  (wb_conv_valid),
      .converged   (wb_converged)
  );

  // Slot and result ports
  always_comb begin
    chn_rd.valid = load_rd || wb_rd;
    chn_rd.slot  = run_slot;
    chn_rd.col   = load_rd ? load_col : wb_col;

    ext_wr.valid = wb_out_valid;
    ext_wr.slot  = run_slot;
    ext_wr.col   = wb_out_col;
    ext_wr.data  = wb_out_ext;

    res_wr.valid = wb_out_valid && (32'(wb_out_col) < INFO_COLS);
    res_wr.entry = run_entry;
    res_wr.addr  = RES_ADDR_W'(wb_out_col);
    res_wr.data  = wb_out_decision;
  end

  // Run status
  always_comb begin
    rsp             = '0;
    rsp.busy        = (state != ST_IDLE) || start_q;
    rsp.writeback   = wb_started || wb_out_valid;
    rsp.done        = (state == ST_DONE);
    rsp.aborted     = (state == ST_DONE) && run_aborted;
    rsp.converged   = (state == ST_DONE) && run_converged;
    rsp.local_iters = iters;
  end

  // Fields that the last stages no longer need
  logic unused_ctl;
  assign unused_ctl = ^{rd5.col, rd5.shift, rd5.zero, wr4.back_shift, wr4.pos};

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) req.start |-> (state == ST_IDLE) && !start_q);
  done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.done |=> !rsp.done);
  no_write_before_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ext_wr.valid || res_wr.valid) |-> (state == ST_WB));
  no_request_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort |=> !(chn_rd.valid || ext_wr.valid || res_wr.valid));
  finished_layer_taken :
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid |-> !fin_held);
  writeback_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (state == ST_WB) |-> (pending == '0));
  load_and_iterate_apart :
  assert property (@(posedge clk) disable iff (!rst_n) load3_valid |-> !wr4.valid);
  writeback_app_read_free :
  assert property (@(posedge clk) disable iff (!rst_n) wb1_valid |-> !issue);
`endif

endmodule
