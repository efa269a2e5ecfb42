// Sector buffer and scheduler testbench

`timescale 1ns / 1ps

module tb_sbuf;
  import dsg_pkg::*;

`ifdef DSG_SMALL_BUILD
  localparam dsg_cfg_t CFG = DSG_SMALL;
`else
  localparam dsg_cfg_t CFG = DSG_LARGE;
`endif
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned RESULTS = CFG.results;
  localparam int unsigned BEATS = 2 * SMP_PER_WORD * 8 / LANES;
  localparam int unsigned LLR_DEPTH = 8;
  localparam int unsigned RES_DEPTH = 16;
  localparam int unsigned SMP_DEPTH = BEATS * LANES / SMP_PER_WORD;
  localparam int unsigned WATCHDOG = 1_500_000;
  localparam logic [15:0] MAGIC = 16'h5B0F;
  localparam int NEVER = 32'h7FFF_FFFF;
  localparam bit HOLD_LATER = SLOTS < 4;

  // Top-zone budgets scaled to a gate period of BEATS + 3 clocks
  localparam int ITER_GLOBAL_TOP = 6;
  localparam int GATE_PERIOD = BEATS + 3;
  localparam int ZONE_PERIOD = (SLOTS < 4) ? 9216 : 4608;
  localparam int PASS_BUDGET = (SLOTS < 4) ? 4774 : 2470;
  localparam int DET_SCALED = GATE_PERIOD * PASS_BUDGET / ZONE_PERIOD;
  localparam int DEC_SCALED = GATE_PERIOD * 2890 / ZONE_PERIOD - LLR_DEPTH - RES_DEPTH - 1;
  localparam int HARD_BOUND = (SLOTS < 4) ? 3 : 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Unit ports
  dsg_set_t                              set;
  logic                                  set_load;
  dsg_cap_req_t                          cap_req;
  logic         [     LANES-1:0][EQ_W:0] cap_sample;
  dsg_cap_rsp_t                          cap_rsp;
  dsg_det_req_t                          det_req;
  dsg_det_rsp_t                          det_rsp;
  dsg_smp_rd_t                           det_smp_rd;
  logic         [SMP_WORD_W-1:0]         det_smp_data;
  dsg_llr_rd_t                           det_ext_rd;
  logic         [LLR_WORD_W-1:0]         det_ext_data;
  dsg_llr_wr_t                           det_chn_wr;
  dsg_dec_req_t                          dec_req;
  dsg_dec_rsp_t                          dec_rsp;
  dsg_llr_rd_t                           dec_chn_rd;
  logic         [LLR_WORD_W-1:0]         dec_chn_data;
  dsg_llr_wr_t                           dec_ext_wr;
  dsg_res_wr_t                           dec_res_wr;
  logic                                  rec_valid;
  dsg_rec_t                              rec;
  logic                                  rec_take;
  logic                                  rec_release;
  dsg_res_rd_t                           res_rd;
  logic         [RES_WORD_W-1:0]         res_data;
  logic                                  overrun_pulse;

  dsg_sbuf #(
      .CFG      (CFG),
      .BEATS    (BEATS),
      .LLR_DEPTH(LLR_DEPTH),
      .RES_DEPTH(RES_DEPTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .set          (set),
      .set_load     (set_load),
      .cap_req      (cap_req),
      .cap_sample   (cap_sample),
      .cap_rsp      (cap_rsp),
      .det_req      (det_req),
      .det_rsp      (det_rsp),
      .det_smp_rd   (det_smp_rd),
      .det_smp_data (det_smp_data),
      .det_ext_rd   (det_ext_rd),
      .det_ext_data (det_ext_data),
      .det_chn_wr   (det_chn_wr),
      .dec_req      (dec_req),
      .dec_rsp      (dec_rsp),
      .dec_chn_rd   (dec_chn_rd),
      .dec_chn_data (dec_chn_data),
      .dec_ext_wr   (dec_ext_wr),
      .dec_res_wr   (dec_res_wr),
      .rec_valid    (rec_valid),
      .rec          (rec),
      .rec_take     (rec_take),
      .rec_release  (rec_release),
      .res_rd       (res_rd),
      .res_data     (res_data),
      .overrun_pulse(overrun_pulse)
  );

  int unsigned errors = 0;

  task automatic note(input string text);
    $display("tb_sbuf: clock %0d: %s", cycle, text);
  endtask

  task automatic fail(input string text);
    $display("tb_sbuf: ERROR at clock %0d: %s", cycle, text);
    errors++;
  endtask

  // Tagged contents, so that a word read from the wrong sector or iteration shows
  function automatic logic [7:0] sample_value(input int seq, input int k);
    return 8'((seq * 29) ^ (k * 7) ^ (k >> 3));
  endfunction

  function automatic logic [SMP_WORD_W-1:0] sample_word(input int seq, input int addr);
    logic [SMP_WORD_W-1:0] word;
    for (int i = 0; i < SMP_PER_WORD; i++) begin
      word[8*i+:8] = sample_value(seq, SMP_PER_WORD * addr + i);
    end
    return word;
  endfunction

  function automatic logic [35:0] tag(input int seq, input int iter, input int index);
    return {MAGIC, 8'(seq), 4'(iter), 8'(index)};
  endfunction

  // Knobs set by the phases
  int unsigned det_min = 20;
  int unsigned det_max = 80;
  int unsigned dec_min = 10;
  int unsigned dec_max = 100;
  int unsigned converge_pct = 50;
  int unsigned take_max = 30;
  int unsigned release_max = 40;
  bit          out_stall = 1'b0;

  // Detector stand-in
  bit          det_run;
  bit          det_finishing;
  int          det_k;
  int          det_len;
  int          det_seq;
  int          det_gi;
  bit          det_chk_smp       [2];
  int          det_chk_smp_addr  [2];
  bit          det_chk_ext       [2];
  int          det_chk_ext_col   [2];
  int          det_chk_seq       [2];
  int          det_chk_gi        [2];
  int          hard_seq = -1;
  dsg_rec_t    hard_rec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_rsp <= '0;
      det_smp_rd <= '0;
      det_ext_rd <= '0;
      det_chn_wr <= '0;
      det_run = 1'b0;
      det_finishing = 1'b0;
      det_chk_smp = '{default: 1'b0};
      det_chk_ext = '{default: 1'b0};
    end else begin
      // Check the words read two clocks before
      // Compare with !== so that a word the memory never wrote (X) fails too
      if (det_chk_smp[1] && det_smp_data !== sample_word(det_chk_seq[1], det_chk_smp_addr[1])) begin
        fail($sformatf(
             "detector read sample word %0d of seq %0d wrong", det_chk_smp_addr[1], det_chk_seq[1]
             ));
      end
      if (det_chk_ext[1] && det_ext_data[35:0] !== tag(
              det_chk_seq[1], det_chk_gi[1], det_chk_ext_col[1]
          )) begin
        fail($sformatf(
             "detector read extrinsic column %0d of seq %0d iteration %0d wrong",
             det_chk_ext_col[1],
             det_chk_seq[1],
             det_chk_gi[1]
             ));
      end
      det_chk_smp[1] = det_chk_smp[0];
      det_chk_smp_addr[1] = det_chk_smp_addr[0];
      det_chk_ext[1] = det_chk_ext[0];
      det_chk_ext_col[1] = det_chk_ext_col[0];
      det_chk_seq[1] = det_chk_seq[0];
      det_chk_gi[1] = det_chk_gi[0];
      det_chk_smp[0] = det_smp_rd.valid;
      det_chk_smp_addr[0] = int'(det_smp_rd.addr);
      det_chk_ext[0] = det_ext_rd.valid;
      det_chk_ext_col[0] = int'(det_ext_rd.col);
      det_chk_seq[0] = det_seq;
      det_chk_gi[0] = det_gi;

      det_rsp.done <= 1'b0;
      det_smp_rd.valid <= 1'b0;
      det_ext_rd.valid <= 1'b0;
      det_chn_wr.valid <= 1'b0;
      if (det_req.cancel) begin
        det_run = 1'b0;
        det_finishing = 1'b0;
        det_rsp.busy <= 1'b0;
        det_chk_smp = '{default: 1'b0};
        det_chk_ext = '{default: 1'b0};
      end else if (det_req.start) begin
        if (det_run || det_finishing) begin
          fail("detector started while busy");
        end
        det_run = 1'b1;
        det_k   = 0;
        det_len = $urandom_range(det_min, det_max);
        if (det_len < 3 * LLR_DEPTH) begin
          det_len = 3 * LLR_DEPTH;
        end
        det_seq = int'(det_req.desc.seq);
        det_gi  = int'(det_req.desc.global_iter);
        det_rsp.busy <= 1'b1;
        det_smp_rd.slot <= det_req.slot;
        det_ext_rd.slot <= det_req.slot;
        det_chn_wr.slot <= det_req.slot;
      end else if (det_finishing) begin
        det_finishing = 1'b0;
        det_rsp.done <= 1'b1;
        det_rsp.busy <= 1'b0;
        det_rsp.sums_applied <= 1'($urandom);
      end else if (det_run) begin
        case (det_k % 3)
          0: begin
            det_smp_rd.valid <= 1'b1;
            det_smp_rd.addr  <= SMP_ADDR_W'((det_k * 7) % SMP_DEPTH);
          end
          1: begin
            if (det_gi != 0) begin
              det_ext_rd.valid <= 1'b1;
              det_ext_rd.col   <= COL_IDX_W'((det_k / 3) % LLR_DEPTH);
            end
          end
          default: begin
            if (det_k / 3 < LLR_DEPTH) begin
              det_chn_wr.valid <= 1'b1;
              det_chn_wr.col   <= COL_IDX_W'(det_k / 3);
              det_chn_wr.data  <= LLR_WORD_W'(tag(det_seq, det_gi, det_k / 3));
            end
          end
        endcase
        det_k++;
        if (det_k == det_len) begin
          det_run = 1'b0;
          det_finishing = 1'b1;
        end
      end
    end
  end

  // Decoder stand-in
  typedef enum int {
    DEC_IDLE,
    DEC_LOAD,
    DEC_ITER,
    DEC_WRITEBACK,
    DEC_DONE,
    DEC_ABORT
  } dec_phase_e;

  dec_phase_e dec_phase;
  int         dec_k;
  int         dec_len;
  int         dec_seq;
  int         dec_gi;
  int         dec_local;
  bit         dec_chk    [2];
  int         dec_chk_col[2];
  int         dec_chk_seq[2];
  int         dec_chk_gi [2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_rsp <= '0;
      dec_chn_rd <= '0;
      dec_ext_wr <= '0;
      dec_res_wr <= '0;
      dec_phase = DEC_IDLE;
      dec_chk   = '{default: 1'b0};
    end else begin
      // Check the words read two clocks before
      if (dec_chk[1] && dec_chn_data[35:0] !== tag(
              dec_chk_seq[1], dec_chk_gi[1], dec_chk_col[1]
          )) begin
        fail($sformatf(
             "decoder read channel column %0d of seq %0d iteration %0d wrong",
             dec_chk_col[1],
             dec_chk_seq[1],
             dec_chk_gi[1]
             ));
      end
      dec_chk[1] = dec_chk[0];
      dec_chk_col[1] = dec_chk_col[0];
      dec_chk_seq[1] = dec_chk_seq[0];
      dec_chk_gi[1] = dec_chk_gi[0];
      dec_chk[0] = dec_chn_rd.valid;
      dec_chk_col[0] = int'(dec_chn_rd.col);
      dec_chk_seq[0] = dec_seq;
      dec_chk_gi[0] = dec_gi;

      dec_rsp.done <= 1'b0;
      dec_rsp.aborted <= 1'b0;
      dec_chn_rd.valid <= 1'b0;
      dec_ext_wr.valid <= 1'b0;
      dec_res_wr.valid <= 1'b0;
      if (dec_req.cancel && dec_phase inside {DEC_LOAD, DEC_ITER}) begin
        dec_phase = DEC_ABORT;
        dec_chk   = '{default: 1'b0};
      end
      case (dec_phase)
        DEC_IDLE: begin
          if (dec_req.start) begin
            dec_phase = DEC_LOAD;
            dec_k = 0;
            dec_seq = int'(dec_req.desc.seq);
            dec_gi = int'(dec_req.desc.global_iter);
            dec_len = $urandom_range(dec_min, dec_max);
            dec_local = $urandom_range(1, 15);
            dec_rsp.busy <= 1'b1;
            dec_chn_rd.slot <= dec_req.slot;
            dec_ext_wr.slot <= dec_req.slot;
            dec_res_wr.entry <= dec_req.entry;
          end
        end
        DEC_LOAD: begin
          dec_chn_rd.valid <= 1'b1;
          dec_chn_rd.col   <= COL_IDX_W'(dec_k);
          dec_k++;
          if (dec_k == LLR_DEPTH) begin
            dec_phase = DEC_ITER;
            dec_k = 0;
          end
        end
        DEC_ITER: begin
          dec_k++;
          if (dec_k >= dec_len) begin
            dec_phase = DEC_WRITEBACK;
            dec_k = 0;
          end
        end
        DEC_WRITEBACK: begin
          dec_rsp.writeback <= 1'b1;
          dec_res_wr.valid  <= 1'b1;
          dec_res_wr.addr   <= RES_ADDR_W'(dec_k);
          dec_res_wr.data   <= RES_WORD_W'(tag(dec_seq, dec_gi + 1, dec_k));
          if (dec_k < LLR_DEPTH) begin
            dec_ext_wr.valid <= 1'b1;
            dec_ext_wr.col   <= COL_IDX_W'(dec_k);
            dec_ext_wr.data  <= LLR_WORD_W'(tag(dec_seq, dec_gi + 1, dec_k));
          end
          dec_k++;
          if (dec_k == RES_DEPTH) begin
            dec_phase = DEC_DONE;
          end
        end
        DEC_DONE: begin
          dec_rsp.done <= 1'b1;
          if (hard_seq >= 0) begin
            dec_rsp.converged <= dec_seq != hard_seq;
          end else begin
            dec_rsp.converged <= $urandom_range(0, 99) < converge_pct;
          end
          dec_rsp.local_iters <= ITER_W'(dec_local);
          dec_phase = DEC_IDLE;
        end
        default: begin
          dec_rsp.done <= 1'b1;
          dec_rsp.aborted <= 1'b1;
          dec_rsp.converged <= 1'b0;
          dec_phase = DEC_IDLE;
        end
      endcase
      if (dec_phase == DEC_IDLE && !dec_req.start) begin
        dec_rsp.busy <= 1'b0;
      end
      if (dec_rsp.done) begin
        dec_rsp.writeback <= 1'b0;
      end
    end
  end

  // Output stand-in: take in order, read the entry, release later
  int       out_delay;
  bit       out_reading;
  int       out_k;
  dsg_rec_t out_rec;
  bit       out_chk         [2];
  int       out_chk_addr    [2];
  dsg_rec_t out_chk_rec     [2];
  int       release_due     [$];
  int       records_out = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_take <= 1'b0;
      rec_release <= 1'b0;
      res_rd <= '0;
      out_delay = 0;
      out_reading = 1'b0;
      out_chk = '{default: 1'b0};
      release_due.delete();
    end else begin
      // Check the words read two clocks before
      if (out_chk[1]) begin
        if (res_data[35:0] !== tag(
                out_chk_rec[1].seq, out_chk_rec[1].global_iters, out_chk_addr[1]
            )) begin
          fail($sformatf(
               "seq %0d result word %0d is %09h, expected iteration %0d",
               out_chk_rec[1].seq,
               out_chk_addr[1],
               res_data[35:0],
               out_chk_rec[1].global_iters
               ));
        end
      end
      out_chk[1] = out_chk[0];
      out_chk_addr[1] = out_chk_addr[0];
      out_chk_rec[1] = out_chk_rec[0];
      out_chk[0] = res_rd.valid;
      out_chk_addr[0] = int'(res_rd.addr);
      out_chk_rec[0] = out_rec;

      rec_take <= 1'b0;
      rec_release <= 1'b0;
      res_rd.valid <= 1'b0;
      if (rec_take) begin
        out_rec = rec;
        if (int'(rec.seq) == hard_seq) begin
          hard_rec = rec;
        end
        records_out++;
        out_reading = rec.has_data;
        out_k = 0;
        if (!rec.has_data) begin
          release_due.push_back(cycle + $urandom_range(2, release_max));
        end
      end else if (out_reading) begin
        res_rd.valid <= 1'b1;
        res_rd.entry <= out_rec.entry;
        res_rd.addr  <= RES_ADDR_W'(out_k);
        out_k++;
        if (out_k == RES_DEPTH) begin
          out_reading = 1'b0;
          release_due.push_back(cycle + $urandom_range(2, release_max));
        end
      end else if (out_delay != 0) begin
        out_delay--;
      end else if (rec_valid && !out_stall) begin
        rec_take <= 1'b1;
        out_delay = $urandom_range(0, take_max);
      end
      if (release_due.size() != 0 && !out_stall && cycle >= release_due[0]) begin
        void'(release_due.pop_front());
        rec_release <= 1'b1;
      end
    end
  end

  // Reference model of the buffer rules, by sequence number
  typedef enum int {
    M_NONE,
    M_OPEN,
    M_CAPTURE,
    M_DROP,
    M_WAIT_DET,
    M_ON_DET,
    M_WAIT_DEC,
    M_ON_DEC,
    M_ORPHAN,
    M_DONE
  } m_state_e;

  typedef struct {
    m_state_e     state;
    int           slot;
    int           zone;
    int           iter_global;
    bit           sm2;
    bit           sums;
    bit           conv;
    int           local_iters;
    int           gi;
    bit           valid;
    int           ready_det;
    int           ready_dec;
    int           set_id;
    bit           handed;
    dsg_rd_info_t rd_info;
    bit           no_sums;
    dsg_rec_t     outcome;
  } m_sector_t;

  m_sector_t m_sec                  [  256];
  int        m_head;
  int        m_take;
  int        m_tail;
  int        m_cap;
  bit        m_slot_used            [SLOTS];
  int        m_slot_seq             [SLOTS];
  int        m_drain_until          [SLOTS];
  int        m_entries;
  int        m_det;
  int        m_dec;
  int        m_det_end;
  int        m_det_cancel;
  int        m_dec_end;
  bit        prev_first;
  bit        prev_det_busy;
  bit        prev_dec_busy;
  bit        prev_dec_done;
  bit        prev2_dec_busy;
  bit        prev2_dec_done;
  int        m_det_due = 0;
  bit        m_pending_start;
  int        m_dec_due = 0;
  int        m_commits = 0;
  int        m_run_set;
  int        m_reloads = 0;
  int        m_handed = 0;
  int        m_early_reclaims = 0;
  int        m_open_set = -1;
  bit        exp_accept;
  bit        exp_refuse;
  bit        exp_ok;
  bit        exp_fail;
  bit        exp_det_cancel;
  bit        exp_dec_cancel;
  int        m_refused = 0;
  int        m_reclaims = 0;
  int        m_orphans = 0;
  int        m_partial = 0;
  int        m_no_data_reclaims = 0;
  int        m_alloc_fails = 0;

  task automatic model_reset();
    m_head = 0;
    m_take = 0;
    m_tail = 0;
    m_cap = -1;
    m_entries = 0;
    m_det = -1;
    m_dec = -1;
    m_det_end = -10;
    m_det_cancel = -10;
    m_dec_end = -10;
    prev_first = 1'b0;
    prev_det_busy = 1'b0;
    prev_dec_busy = 1'b0;
    prev_dec_done = 1'b0;
    prev2_dec_busy = 1'b0;
    prev2_dec_done = 1'b0;
    m_pending_start = 1'b0;
    m_run_set = -1;
    for (int k = 0; k < SLOTS; k++) begin
      m_slot_used[k]   = 1'b0;
      m_drain_until[k] = 0;
    end
    for (int s = 0; s < 256; s++) begin
      m_sec[s].state = M_NONE;
    end
    exp_accept = 1'b0;
    exp_refuse = 1'b0;
    exp_ok = 1'b0;
    exp_fail = 1'b0;
    exp_det_cancel = 1'b0;
    exp_dec_cancel = 1'b0;
  endtask

  function automatic int idx(input int seq);
    return seq & 255;
  endfunction

  // Model sequence number of an 8-bit one
  function automatic int to_model(input logic [SEQ_W-1:0] seq);
    return m_head + ((int'(seq) - m_head) & 255);
  endfunction

  task automatic finish(input int seq, input bit has_data, input dsg_end_e reason, input bit sm2,
                        input bit partial);
    dsg_rec_t r;
    int       i;
    i = idx(seq);
    r = '0;
    r.seq = SEQ_W'(seq);
    r.has_data = has_data;
    r.reason = reason;
    r.sm2_framed = sm2;
    r.zone_id = ZONE_IDX_W'(m_sec[i].zone);
    if (m_sec[i].state inside {M_WAIT_DET, M_ON_DET, M_WAIT_DEC, M_ON_DEC, M_ORPHAN}) begin
      r.converged = m_sec[i].conv;
      r.partial = partial;
      r.sums_applied = m_sec[i].sums;
      r.global_iters = ITER_W'(m_sec[i].gi);
      r.local_iters = ITER_W'(m_sec[i].local_iters);
      r.rd_info = m_sec[i].rd_info;
    end else begin
      r.rd_info = cap_req.rd_info;
    end
    m_sec[i].outcome = r;
    m_sec[i].state   = M_DONE;
  endtask

  function automatic bit iterating(input m_state_e state);
    return state inside {M_WAIT_DET, M_ON_DET, M_WAIT_DEC, M_ON_DEC};
  endfunction

  // Grant order: first passes and runs ahead of later ones, each kind oldest first
  function automatic bit outranks(input int a, input int b);
    bit a_first;
    bit b_first;
    a_first = m_sec[idx(a)].gi == 0;
    b_first = m_sec[idx(b)].gi == 0;
    return (a_first && !b_first) || (a_first == b_first && a < b);
  endfunction

  function automatic bit det_waiting(input int seq);
    int i;
    i = idx(seq);
    return m_sec[i].state == M_WAIT_DET && m_sec[i].ready_det <= cycle - 1 &&
        m_drain_until[m_sec[i].slot] <= cycle - 1;
  endfunction

  function automatic bit dec_waiting(input int seq);
    int i;
    i = idx(seq);
    return m_sec[i].state == M_WAIT_DEC && m_sec[i].ready_dec <= cycle - 1;
  endfunction

  // A sector being captured, or waiting for its first pass
  function automatic bit first_pending();
    for (int o = m_head; o < m_tail; o++) begin
      m_sector_t sector;
      sector = m_sec[idx(o)];
      if (sector.state == M_CAPTURE || (sector.state == M_WAIT_DET && sector.gi == 0)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A detector grant the rules call for in the clock before: an idle detector, no first beat, a
  // ready sector that the hold of later passes lets through, and no older sector that waits for
  // its first pass behind a draining decoder run
  function automatic bit det_grant_due();
    bit any_first;
    bit any_later;
    int oldest;
    if (m_det >= 0 || m_det_end == cycle - 1 || prev_det_busy || prev_first ||
        cycle - 1 < m_det_cancel + 4) begin
      return 1'b0;
    end
    any_first = 1'b0;
    any_later = 1'b0;
    oldest = -1;
    for (int o = m_head; o < m_tail; o++) begin
      m_sector_t sector;
      sector = m_sec[idx(o)];
      if (oldest < 0 && sector.state == M_WAIT_DET && sector.gi == 0 &&
          sector.ready_det <= cycle - 1) begin
        oldest = o;
      end
      if (det_waiting(o)) begin
        if (sector.gi == 0) begin
          any_first = 1'b1;
        end else begin
          any_later = 1'b1;
        end
      end
    end
    if (oldest >= 0 && m_drain_until[m_sec[idx(oldest)].slot] > cycle - 1) begin
      return 1'b0;
    end
    return any_first || (any_later && !(HOLD_LATER && m_pending_start && m_det_end != cycle - 2));
  endfunction

  // A decoder grant the rules call for in the clock before: no run outstanding, busy low in the
  // clock before that or ended by a done there, no first beat, and a ready sector
  function automatic bit dec_grant_due();
    if (m_dec >= 0 || m_dec_end == cycle - 1 || (prev2_dec_busy && !prev2_dec_done) || prev_first)
    begin
      return 1'b0;
    end
    for (int o = m_head; o < m_tail; o++) begin
      if (dec_waiting(o)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Free slots, entries and the reclaim victim as the buffer sees them before this clock
  task automatic model_clock();
    int       free_slot;
    int       victim;
    bit       alloc;
    m_state_e victim_state;
    int       s;
    int       i;

    // Answers due from the clock before
    if (cap_rsp.accept != exp_accept || cap_rsp.refuse != exp_refuse) begin
      fail($sformatf(
           "open answered accept %0b refuse %0b, model %0b %0b",
           cap_rsp.accept,
           cap_rsp.refuse,
           exp_accept,
           exp_refuse
           ));
    end
    if (overrun_pulse != exp_refuse) begin
      fail("overrun pulse differs from the refusal");
    end
    if (cap_rsp.alloc_ok != exp_ok || cap_rsp.alloc_fail != exp_fail) begin
      fail($sformatf(
           "first beat answered ok %0b fail %0b, model %0b %0b",
           cap_rsp.alloc_ok,
           cap_rsp.alloc_fail,
           exp_ok,
           exp_fail
           ));
    end
    if (det_req.cancel != exp_det_cancel) begin
      fail($sformatf("detector cancel %0b, model %0b", det_req.cancel, exp_det_cancel));
    end
    if (dec_req.cancel != exp_dec_cancel) begin
      fail($sformatf("decoder cancel %0b, model %0b", dec_req.cancel, exp_dec_cancel));
    end
    exp_accept = 1'b0;
    exp_refuse = 1'b0;
    exp_ok = 1'b0;
    exp_fail = 1'b0;
    exp_det_cancel = 1'b0;
    exp_dec_cancel = 1'b0;

    // Grants the rules call for in the clock before must not be withheld
    if (det_grant_due()) begin
      m_det_due++;
      if (!det_req.start) begin
        fail($sformatf("detector idle with a sector ready, no grant in clock %0d", cycle - 1));
      end
    end
    if (dec_grant_due()) begin
      m_dec_due++;
      if (!dec_req.start) begin
        fail($sformatf("decoder idle with a sector ready, no grant in clock %0d", cycle - 1));
      end
    end

    // Grants made in the clock before, oldest ready first
    if (det_req.start) begin
      s = to_model(det_req.desc.seq);
      i = idx(s);
      if (m_sec[i].state != M_WAIT_DET || m_sec[i].ready_det > cycle - 1 ||
          m_drain_until[m_sec[i].slot] > cycle - 1) begin
        fail($sformatf("detector granted seq %0d that was not ready", s));
      end
      if (int'(det_req.slot) != m_sec[i].slot || int'(det_req.desc.global_iter) != m_sec[i].gi)
      begin
        fail($sformatf(
             "detector grant for seq %0d has slot %0d iteration %0d",
             s,
             det_req.slot,
             det_req.desc.global_iter
             ));
      end
      for (int o = m_head; o < m_tail; o++) begin
        if (o != s && det_waiting(o) && outranks(o, s)) begin
          fail($sformatf("detector granted seq %0d ahead of seq %0d", s, o));
        end
      end
      if (HOLD_LATER && m_sec[i].gi != 0 && first_pending() && m_det_end != cycle - 2) begin
        fail($sformatf("detector granted a later pass of seq %0d while a first pass was pending", s
             ));
      end
      if (det_req.desc.no_sums != m_sec[i].no_sums) begin
        fail($sformatf(
             "detector pass of seq %0d has no_sums %0b, model %0b",
             s,
             det_req.desc.no_sums,
             m_sec[i].no_sums
             ));
      end
      // Expect a reload when the set differs from the one the detector last loaded
      if (m_sec[i].gi == 0) begin
        bit want;
        want = m_sec[i].set_id != m_run_set;
        if (det_req.desc.reload != want) begin
          fail($sformatf(
               "first pass of seq %0d has reload mark %0b, model %0b (set %0d, running set %0d)",
               s,
               det_req.desc.reload,
               want,
               m_sec[i].set_id,
               m_run_set
               ));
        end
        if (want) begin
          m_run_set = m_sec[i].set_id;
          m_reloads++;
          if (m_sec[i].handed) begin
            m_handed++;
          end
        end
      end
      m_sec[i].state = M_ON_DET;
      m_det = s;
    end
    if (dec_req.start) begin
      s = to_model(dec_req.desc.seq);
      i = idx(s);
      if (m_sec[i].state != M_WAIT_DEC || m_sec[i].ready_dec > cycle - 1) begin
        fail($sformatf("decoder granted seq %0d that was not ready", s));
      end
      if (int'(dec_req.slot) != m_sec[i].slot || int'(dec_req.desc.global_iter) != m_sec[i].gi)
      begin
        fail($sformatf(
             "decoder grant for seq %0d has slot %0d iteration %0d",
             s,
             dec_req.slot,
             dec_req.desc.global_iter
             ));
      end
      for (int o = m_head; o < m_tail; o++) begin
        if (o != s && dec_waiting(o) && outranks(o, s)) begin
          fail($sformatf("decoder granted seq %0d ahead of seq %0d", s, o));
        end
      end
      m_sec[i].state = M_ON_DEC;
      m_dec = s;
    end

    // First pass pending as the buffer sees it from the start of this clock
    m_pending_start = first_pending();

    // Commits count toward a sector opened in the same clock
    if (set_load) begin
      m_commits++;
    end

    // Open
    if (cap_req.open) begin
      bit handed;
      handed = m_commits == m_open_set;
      m_open_set = m_commits;
      exp_accept = (m_tail - m_head) < RECORDS;
      exp_refuse = !exp_accept;
      if (exp_refuse) begin
        m_refused++;
      end else begin
        i = idx(m_tail);
        m_sec[i].state = M_OPEN;
        m_sec[i].zone = int'(set.zone_id);
        m_sec[i].iter_global = int'(set.zone.iter_global);
        m_sec[i].sm2 = 1'b0;
        m_sec[i].sums = 1'b0;
        m_sec[i].conv = 1'b0;
        m_sec[i].local_iters = 0;
        m_sec[i].gi = 0;
        m_sec[i].valid = 1'b0;
        m_sec[i].set_id = m_commits;
        m_sec[i].handed = handed;
        m_cap = m_tail;
        m_tail++;
      end
    end

    // Allocation decided on the state before this clock
    free_slot = -1;
    victim = -1;
    alloc = 1'b0;
    victim_state = M_NONE;
    if (cap_req.first) begin
      for (int k = SLOTS - 1; k >= 0; k--) begin
        if (!m_slot_used[k]) begin
          free_slot = k;
        end
      end
      for (int o = m_head; o < m_tail; o++) begin
        if (victim < 0 && iterating(m_sec[idx(o)].state)) begin
          victim = o;
        end
      end
      alloc = (m_entries < RESULTS) && (free_slot >= 0 || victim >= 0);
      exp_ok = alloc;
      exp_fail = !alloc;
      if (!alloc) begin
        m_alloc_fails++;
      end
      if (victim >= 0) begin
        victim_state = m_sec[idx(victim)].state;
      end
    end

    // Completions of this clock
    if (det_rsp.done && m_det >= 0) begin
      m_det_end = cycle;
      i = idx(m_det);
      if (m_sec[i].gi == 0) begin
        m_sec[i].sums = det_rsp.sums_applied;
      end
      m_sec[i].state = M_WAIT_DEC;
      m_sec[i].ready_dec = cycle + 1;
      m_det = -1;
    end
    if (dec_rsp.done) begin
      i = idx(m_dec);
      if (m_sec[i].state == M_ORPHAN) begin
        if (!dec_rsp.aborted) begin
          m_sec[i].valid = 1'b1;
          m_sec[i].gi++;
          m_sec[i].conv = dec_rsp.converged;
          m_sec[i].local_iters = int'(dec_rsp.local_iters);
        end
        m_drain_until[m_sec[i].slot] = cycle + 1;
        if (m_sec[i].valid) begin
          m_partial++;
        end else begin
          m_entries--;
          m_no_data_reclaims++;
        end
        finish(m_dec, m_sec[i].valid, m_sec[i].valid ? END_OK : END_RECLAIMED, m_sec[i].sm2,
               m_sec[i].valid);
      end else begin
        if (dec_rsp.aborted) begin
          fail("decoder run aborted without a cancel");
        end
        m_sec[i].valid = 1'b1;
        m_sec[i].gi++;
        m_sec[i].conv = dec_rsp.converged;
        m_sec[i].local_iters = int'(dec_rsp.local_iters);
        if (dec_rsp.converged || m_sec[i].gi >= m_sec[i].iter_global) begin
          m_slot_used[m_sec[i].slot] = 1'b0;
          finish(m_dec, 1'b1, END_OK, m_sec[i].sm2, 1'b0);
        end else begin
          m_sec[i].state = M_WAIT_DET;
          m_sec[i].ready_det = cycle + 1;
        end
      end
      m_dec = -1;
      m_dec_end = cycle;
    end

    // Allocation, with reclaim of the oldest iterating sector
    if (cap_req.first) begin
      i = idx(m_cap);
      m_sec[i].sm2 = cap_req.sm2_framed;
      if (!alloc) begin
        finish(m_cap, 1'b0, END_NO_SLOT, cap_req.sm2_framed, 1'b0);
        m_sec[i].state = M_DONE;
        m_cap = -1;
      end else begin
        int slot;
        if (free_slot >= 0) begin
          slot = free_slot;
        end else begin
          int v;
          v = idx(victim);
          slot = m_sec[v].slot;
          m_reclaims++;
          if (m_sec[v].state == M_WAIT_DET && m_sec[v].gi == 0) begin
            m_early_reclaims++;
          end
          if (m_sec[v].state == M_DONE) begin
            // The victim finished in this clock on its own
          end else if (victim_state == M_ON_DEC && m_sec[v].state == M_ON_DEC) begin
            m_sec[v].state = M_ORPHAN;
            exp_dec_cancel = 1'b1;
            m_drain_until[slot] = NEVER;
            m_orphans++;
          end else begin
            if (m_sec[v].state == M_ON_DET) begin
              exp_det_cancel = 1'b1;
              m_det = -1;
              m_det_cancel = cycle;
            end
            if (m_sec[v].valid) begin
              m_partial++;
            end else begin
              m_entries--;
              m_no_data_reclaims++;
            end
            finish(victim, m_sec[v].valid, m_sec[v].valid ? END_OK : END_RECLAIMED, m_sec[v].sm2,
                   m_sec[v].valid);
          end
        end
        m_sec[i].state = M_CAPTURE;
        m_sec[i].rd_info = cap_req.rd_info;
        m_sec[i].no_sums = cap_req.no_sums;
        m_sec[i].slot = slot;
        m_slot_used[slot] = 1'b1;
        m_slot_seq[slot] = m_cap;
        m_entries++;
      end
    end

    // Close and last beat
    if (cap_req.close && m_cap >= 0) begin
      i = idx(m_cap);
      if (m_sec[i].state == M_OPEN) begin
        finish(m_cap, 1'b0, cap_req.reason, 1'b0, 1'b0);
      end else if (m_sec[i].state == M_CAPTURE) begin
        m_slot_used[m_sec[i].slot] = 1'b0;
        m_entries--;
        finish(m_cap, 1'b0, cap_req.reason, m_sec[i].sm2, 1'b0);
      end
      m_cap = -1;
    end
    if (cap_req.last && m_cap >= 0) begin
      i = idx(m_cap);
      if (m_sec[i].state == M_CAPTURE) begin
        m_sec[i].state = M_WAIT_DET;
        m_sec[i].ready_det = cycle + 2;
        m_sec[i].rd_info = cap_req.rd_info;
        m_sec[i].no_sums = cap_req.no_sums;
      end
      m_cap = -1;
    end

    // Output side
    if (rec_release) begin
      i = idx(m_head);
      if (m_head >= m_take) begin
        fail("release before the record was taken");
      end else if (m_sec[i].outcome.has_data) begin
        m_entries--;
      end
      m_sec[i].state = M_NONE;
      m_head++;
    end
    if (rec_valid && (m_take >= m_tail || m_sec[idx(m_take)].state != M_DONE)) begin
      fail($sformatf("record %0d offered before it was finished", m_take));
    end
    if (rec_take) begin
      dsg_rec_t expected;
      expected = m_sec[idx(m_take)].outcome;
      expected.entry = rec.entry;
      if (!rec_valid) begin
        fail("take without a record");
      end else if (rec != expected) begin
        fail($sformatf(
             "record seq %0d: got has_data %0b reason %0d partial %0b conv %0b gi %0d li %0d sums %0b sm2 %0b zone %0d readers %05h; model has_data %0b reason %0d partial %0b conv %0b gi %0d li %0d sums %0b sm2 %0b zone %0d readers %05h",
             rec.seq,
             rec.has_data,
             rec.reason,
             rec.partial,
             rec.converged,
             rec.global_iters,
             rec.local_iters,
             rec.sums_applied,
             rec.sm2_framed,
             rec.zone_id,
             rec.rd_info,
             expected.has_data,
             expected.reason,
             expected.partial,
             expected.converged,
             expected.global_iters,
             expected.local_iters,
             expected.sums_applied,
             expected.sm2_framed,
             expected.zone_id,
             expected.rd_info
             ));
      end
      m_take++;
    end

    // Inputs of this clock that decide the grants of the next
    prev_first = cap_req.first;
    prev_det_busy = det_rsp.busy;
    prev2_dec_busy = prev_dec_busy;
    prev2_dec_done = prev_dec_done;
    prev_dec_busy = dec_rsp.busy;
    prev_dec_done = dec_rsp.done;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_clock();
    end
  end

  // Capture driver
  int unsigned gates = 0;
  int unsigned accepted = 0;
  int          drv_seq = 0;
  bit          abort_traffic = 1'b0;

  task automatic tick();
    @(posedge clk);
  endtask

  task automatic gate(input int mode, input int iter_global, input int wait_clocks);
    int seq;
    int drop_at;
    gates++;
    cap_req <= '0;
    set.zone_id <= ZONE_IDX_W'($urandom);
    set.zone.iter_global <= ITER_W'(iter_global);
    set.zone.iter_local <= ITER_W'($urandom_range(1, 8));
    load_with_open = ($urandom_range(0, 9) == 0);
    tick();
    cap_req.open <= 1'b1;
    tick();
    cap_req.open <= 1'b0;
    tick();
    if (abort_traffic || !rst_n) return;
    if (!cap_rsp.accept) return;
    accepted++;
    seq = drv_seq;
    drv_seq++;
    // Derive the reader status from the sequence, so that the random streams stay as they were
    cap_req.rd_info <= $bits(dsg_rd_info_t)'(32'(seq) * 32'h0002_F1B3 + 32'h0000_0015);
    cap_req.no_sums <= seq[1];
    repeat (wait_clocks) begin
      tick();
      if (abort_traffic || !rst_n) return;
    end
    if (mode == 1) begin
      cap_req.close  <= 1'b1;
      cap_req.reason <= dsg_end_e'($urandom_range(1, 4));
      tick();
      cap_req.close <= 1'b0;
      return;
    end
    drop_at = (mode == 2) ? $urandom_range(1, BEATS - 1) : BEATS;
    for (int b = 0; b < BEATS; b++) begin
      if (b == drop_at) begin
        cap_req.first  <= 1'b0;
        cap_req.beat   <= 1'b0;
        cap_req.last   <= 1'b0;
        cap_req.close  <= 1'b1;
        cap_req.reason <= END_GATE_DROP;
        tick();
        cap_req.close <= 1'b0;
        return;
      end
      cap_req.first <= (b == 0);
      cap_req.sm2_framed <= (b == 0) ? 1'($urandom) : 1'b0;
      cap_req.beat <= 1'b1;
      cap_req.last <= (b == BEATS - 1);
      for (int lane = 0; lane < LANES; lane++) begin
        cap_sample[lane] <= sample_value(seq, b * LANES + lane);
      end
      tick();
      if (abort_traffic || !rst_n) begin
        cap_req <= '0;
        return;
      end
    end
    cap_req <= '0;
  endtask

  initial begin
    cap_req = '0;
    set = '0;
    cap_sample = '0;
  end

  // Commit now and then, sometimes twice between two opens or in the clock of an open
  bit load_with_open = 1'b0;

  initial begin
    set_load = 1'b0;
    forever begin
      @(posedge clk);
      set_load <= ($urandom_range(0, 299) == 0) || load_with_open;
      load_with_open = 1'b0;
    end
  end

  // Traffic of random gates
  task automatic random_traffic(input int count, input int gap_max, input int max_iter);
    for (int n = 0; n < count && !abort_traffic; n++) begin
      int mode;
      int pick;
      pick = $urandom_range(0, 99);
      mode = (pick < 75) ? 0 : ((pick < 88) ? 1 : 2);
      gate(mode, $urandom_range(1, max_iter), $urandom_range(0, 6));
      repeat ($urandom_range(0, gap_max)) tick();
    end
  endtask

  // Captures placed on the decoder's and detector's windows
  task automatic reclaim_traffic(input int count);
    for (int n = 0; n < count; n++) begin
      int pick;
      int guard;
      pick  = $urandom_range(0, 4);
      guard = 0;
      // Burst with slow decoder runs, so that captures land before the first run ends
      if (pick == 4) begin
        dec_min = 150;
        dec_max = 300;
        for (int b = 0; b < SLOTS + 1; b++) begin
          gate(0, 6, 0);
        end
        dec_min = 20;
        dec_max = 80;
      end
      case (pick)
        0:
        while (!dec_rsp.writeback && guard < 3000) begin
          tick();
          guard++;
        end
        1:
        while (!(dec_rsp.busy && !dec_rsp.writeback && dec_req.desc.global_iter == '0) &&
                  guard < 3000) begin
          tick();
          guard++;
        end
        2:
        while (!det_rsp.busy && guard < 3000) begin
          tick();
          guard++;
        end
        default: ;
      endcase
      gate(0, 6, 0);
      repeat ($urandom_range(0, 20)) tick();
    end
  endtask

  // One hard sector among back-to-back neighbours that converge in one iteration, at the
  // top-zone budgets scaled to the gate period. The expected outcome is the schedule model's
  // replay of the same timing (schedule.py --testbench).
  task automatic hard_sector(input int bound, input int iterations, input bit ended);
    int reclaims;
    int fails;
    int taken;
    $display("tb_sbuf: clock %0d: hard sector with a bound of %0d global iterations", cycle, bound);
    det_min = DET_SCALED;
    det_max = DET_SCALED;
    dec_min = DEC_SCALED;
    dec_max = DEC_SCALED;
    take_max = 2;
    release_max = 4;
    reclaims = m_reclaims;
    fails = m_alloc_fails;
    taken = records_out;
    hard_rec = '0;
    for (int n = 0; n < 14; n++) begin
      if (n == 2) begin
        hard_seq = drv_seq & 255;
      end
      gate(0, (n == 2) ? bound : ITER_GLOBAL_TOP, 0);
    end
    wait_drain();
    if (m_alloc_fails != fails || m_reclaims - reclaims != int'(ended)) begin
      fail($sformatf(
           "hard sector case: %0d reclaims and %0d failed allocations",
           m_reclaims - reclaims,
           m_alloc_fails - fails
           ));
    end
    if (!hard_rec.has_data || hard_rec.partial != ended ||
        int'(hard_rec.global_iters) != iterations) begin
      fail($sformatf(
           "hard sector record: has_data %0b partial %0b global iterations %0d",
           hard_rec.has_data,
           hard_rec.partial,
           hard_rec.global_iters
           ));
    end
    $display("tb_sbuf: clock %0d: hard sector took %0d global iterations, %0d records out", cycle,
             hard_rec.global_iters, records_out - taken);
    hard_seq = -1;
  endtask

  task automatic wait_drain();
    int guard;
    guard = 0;
    while ((m_head != m_tail || m_cap >= 0 || release_due.size() != 0) && guard < 200_000) begin
      tick();
      guard++;
    end
    if (guard >= 200_000) begin
      fail($sformatf("records did not drain: head %0d take %0d tail %0d", m_head, m_take, m_tail));
    end
  endtask

  initial begin
    int cycles_left;
    fork
      begin
        repeat (3) tick();
        rst_n = 1'b1;

        $display("tb_sbuf: clock %0d: random traffic, %0d slots, %0d entries", cycle, SLOTS,
                 RESULTS);
        random_traffic(60, 80, 6);
        wait_drain();
        $display("tb_sbuf: clock %0d: %0d gates, %0d records out, %0d reclaims", cycle, gates,
                 records_out, m_reclaims);

        hard_sector(HARD_BOUND, HARD_BOUND, 1'b0);
        if (SLOTS < 4) begin
          hard_sector(HARD_BOUND + 1, HARD_BOUND, 1'b1);
        end

        $display("tb_sbuf: clock %0d: buffer full of sectors that exhaust six iterations", cycle);
        converge_pct = 0;
        det_min = 20;
        det_max = 60;
        dec_min = 20;
        dec_max = 80;
        take_max = 4;
        release_max = 10;
        reclaim_traffic(60);
        wait_drain();
        $display(
            "tb_sbuf: clock %0d: %0d reclaims, %0d during a decoder run, %0d with data, %0d without",
            cycle, m_reclaims, m_orphans, m_partial, m_no_data_reclaims);
        if (m_orphans == 0 || m_partial == 0 || m_no_data_reclaims == 0) begin
          fail("reclaim cases not all reached");
        end

        $display("tb_sbuf: clock %0d: record queue full", cycle);
        converge_pct = 50;
        out_stall = 1'b1;
        for (int n = 0; n < RECORDS + 3; n++) begin
          gate(1, 1, 0);
          repeat (3) tick();
        end
        if (m_refused < 3) begin
          fail($sformatf("only %0d gates refused with the queue full", m_refused));
        end
        out_stall = 1'b0;
        wait_drain();
        $display("tb_sbuf: clock %0d: %0d gates refused", cycle, m_refused);

        $display("tb_sbuf: clock %0d: reset in mid-traffic", cycle);
        take_max = 30;
        release_max = 40;
        fork
          random_traffic(40, 30, 4);
          begin
            repeat ($urandom_range(1500, 3000)) tick();
            $display("tb_sbuf: clock %0d: reset with %0d records outstanding", cycle,
                     m_tail - m_head);
            abort_traffic = 1'b1;
            rst_n = 1'b0;
            repeat (2) tick();
            cap_req <= '0;
          end
        join
        abort_traffic = 1'b0;

        // Release at a falling edge with an open ready for the first rising edge
        @(negedge clk);
        rst_n = 1'b1;
        drv_seq = 0;
        cap_req.open = 1'b1;
        tick();
        cap_req.open <= 1'b0;
        tick();
        if (!cap_rsp.accept) begin
          fail("gate in the first clock after reset not accepted");
        end
        drv_seq = 1;
        cap_req.close  <= 1'b1;
        cap_req.reason <= END_SYNC_TIMEOUT;
        tick();
        cap_req.close <= 1'b0;
        $display("tb_sbuf: clock %0d: gate in the first clock after reset accepted", cycle);
        random_traffic(30, 40, 4);
        wait_drain();

        $display("tb_sbuf: clock %0d: %0d gates, %0d accepted, %0d records out", cycle, gates,
                 accepted, records_out);
        $display("tb_sbuf: %0d commits, %0d first passes marked, %0d of them with a mark handed on",
                 m_commits, m_reloads, m_handed);
        $display("tb_sbuf: %0d sectors reclaimed before their first pass", m_early_reclaims);
        $display("tb_sbuf: %0d detector and %0d decoder grants due at once", m_det_due, m_dec_due);
        if (errors == 0) begin
          $display("TEST PASSED");
        end else begin
          $display("tb_sbuf: %0d errors", errors);
          $display("TEST FAILED");
        end
        $finish;
      end
      begin
        cycles_left = WATCHDOG;
        while (cycles_left > 0) begin
          tick();
          cycles_left--;
        end
        $display("tb_sbuf: ERROR watchdog after %0d clocks", WATCHDOG);
        $display("TEST FAILED");
        $fatal(1);
      end
    join_any
  end

endmodule
