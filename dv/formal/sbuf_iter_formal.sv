// Proof harness for the global iteration bound

module sbuf_iter_formal
  import dsg_pkg::*;
(
    input logic              clk,
    input logic              reset_in,
    input logic [ITER_W-1:0] bound_in,
    input logic              load_in,
    input logic              open_in,
    input logic              first_in,
    input logic              close_in,
    input logic [       2:0] reason_in,
    input logic              det_finish_in,
    input logic              det_sums_in,
    input logic              dec_writeback_in,
    input logic              dec_finish_in,
    input logic              dec_converged_in,
    input logic [ITER_W-1:0] dec_local_in,
    input logic              take_in,
    input logic              send_in,
    input logic              release_in
);

  localparam dsg_cfg_t CFG = '{
      lanes: 2,
      taps: 4,
      lms: LMS_FULL,
      engines: 2,
      slots: 2,
      results: 3,
      readers: 1
  };
  localparam int unsigned BEATS = 2;
  localparam int unsigned COUNT_W = 3;

  // Effective bound, the first pass always runs
  function automatic logic [ITER_W-1:0] bound_of(input logic [ZONE_IDX_W-1:0] zone);
    return (zone[ITER_W-1:0] == '0) ? ITER_W'(1) : zone[ITER_W-1:0];
  endfunction

  // Hold reset in the first clock, leave it free afterwards
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started && !reset_in;

  // Unit ports
  dsg_set_t                              set;
  dsg_cap_req_t                          cap_req;
  logic         [ CFG.lanes-1:0][EQ_W:0] cap_sample;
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
      .LLR_DEPTH(4),
      .RES_DEPTH(4)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .set          (set),
      .set_load     (load_in),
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

  // Give each clock a free bound, and name the zone after it so that every
  // descriptor and record shows the bound its sector was opened with
  always_comb begin
    set                  = '0;
    set.valid            = 1'b1;
    set.zone_id          = ZONE_IDX_W'(bound_in);
    set.zone.iter_global = bound_in;
    cap_sample           = '0;
    det_smp_rd           = '0;
    det_ext_rd           = '0;
    det_chn_wr           = '0;
    dec_chn_rd           = '0;
    dec_ext_wr           = '0;
    dec_res_wr           = '0;
    res_rd               = '0;
  end

  // Capture source: open, wait for the answer, then close or send the beats
  typedef enum logic [1:0] {
    SOURCE_IDLE,
    SOURCE_ASKED,
    SOURCE_OPEN,
    SOURCE_BEATS
  } source_state_e;

  source_state_e               source_state;
  logic          [COUNT_W-1:0] beat_count;

  always_comb begin
    cap_req = '0;
    unique case (source_state)
      SOURCE_IDLE: cap_req.open = open_in;
      SOURCE_OPEN: begin
        cap_req.first  = first_in && !close_in;
        cap_req.beat   = first_in && !close_in;
        cap_req.close  = close_in;
        cap_req.reason = dsg_end_e'(reason_in);
      end
      SOURCE_BEATS: begin
        cap_req.close  = close_in;
        cap_req.reason = END_GATE_DROP;
        cap_req.beat   = !close_in;
        cap_req.last   = !close_in && (beat_count == COUNT_W'(BEATS - 1));
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_state <= SOURCE_IDLE;
      beat_count   <= '0;
    end else begin
      unique case (source_state)
        SOURCE_IDLE:  if (open_in) source_state <= SOURCE_ASKED;
        SOURCE_ASKED: source_state <= cap_rsp.accept ? SOURCE_OPEN : SOURCE_IDLE;
        SOURCE_OPEN: begin
          if (close_in) begin
            source_state <= SOURCE_IDLE;
          end else if (first_in) begin
            source_state <= SOURCE_BEATS;
            beat_count   <= COUNT_W'(1);
          end
        end
        default: begin
          if (close_in || cap_req.last) begin
            source_state <= SOURCE_IDLE;
          end else begin
            beat_count <= beat_count + COUNT_W'(1);
          end
        end
      endcase
    end
  end

  // Abstract detector: a pass ends after any number of clocks
  logic det_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_busy <= 1'b0;
    end else if (det_req.start) begin
      det_busy <= 1'b1;
    end else if (det_req.cancel || det_finish_in) begin
      det_busy <= 1'b0;
    end
  end

  always_comb begin
    det_rsp              = '0;
    det_rsp.busy         = det_busy;
    det_rsp.done         = det_busy && det_finish_in && !det_req.start;
    det_rsp.sums_applied = det_sums_in;
  end

  // Abstract decoder: runs, may write back, then finishes
  typedef enum logic [1:0] {
    DECODE_IDLE,
    DECODE_RUN,
    DECODE_WRITEBACK,
    DECODE_ABORT
  } decode_state_e;

  decode_state_e decode_state;
  dsg_desc_t     decode_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_state <= DECODE_IDLE;
      decode_desc  <= '0;
    end else begin
      unique case (decode_state)
        DECODE_IDLE: begin
          if (dec_req.start) begin
            decode_state <= DECODE_RUN;
            decode_desc  <= dec_req.desc;
          end
        end
        DECODE_RUN: begin
          if (dec_req.cancel) begin
            decode_state <= DECODE_ABORT;
          end else if (dec_writeback_in) begin
            decode_state <= DECODE_WRITEBACK;
          end
        end
        DECODE_WRITEBACK: if (dec_finish_in) decode_state <= DECODE_IDLE;
        default: decode_state <= DECODE_IDLE;
      endcase
    end
  end

  always_comb begin
    dec_rsp = '0;
    dec_rsp.busy = decode_state != DECODE_IDLE;
    dec_rsp.writeback = decode_state == DECODE_WRITEBACK;
    dec_rsp.done        = (decode_state == DECODE_WRITEBACK && dec_finish_in) ||
        (decode_state == DECODE_ABORT);
    dec_rsp.aborted = decode_state == DECODE_ABORT;
    dec_rsp.converged = dec_converged_in && (decode_state == DECODE_WRITEBACK);
    dec_rsp.local_iters = dec_local_in;
  end

  // Output side: take a record, send it, release it later
  logic               out_busy;
  logic [COUNT_W+1:0] sent;

  assign rec_take    = take_in && rec_valid && !out_busy;
  assign rec_release = release_in && (sent != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_busy <= 1'b0;
      sent     <= '0;
    end else begin
      if (rec_take) begin
        out_busy <= 1'b1;
      end else if (out_busy && send_in) begin
        out_busy <= 1'b0;
      end
      sent <= sent + (COUNT_W + 2)'(out_busy && send_in && !rec_take) - (COUNT_W + 2)'(rec_release);
    end
  end

  // Sector whose last allowed run has just finished
  logic              last_run;
  logic [ITER_W-1:0] run_bound;
  logic              final_valid;
  logic [ SEQ_W-1:0] final_seq;

  assign run_bound = bound_of(decode_desc.zone_id);
  assign last_run = dec_rsp.done && !dec_rsp.aborted &&
      (decode_desc.global_iter + ITER_W'(1) >= run_bound);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_valid <= 1'b0;
      final_seq   <= '0;
    end else if (last_run) begin
      final_valid <= 1'b1;
      final_seq   <= decode_desc.seq;
    end else if (rec_take && rec.seq == final_seq) begin
      final_valid <= 1'b0;
    end
  end

`ifndef ITER_LAST_RUN
  // Iteration bound at the unit ports
  always_comb begin
    if (rst_n) begin
      // Passes and runs start below the bound of the sector's zone
      if (det_req.start) begin
        assert (det_req.desc.iter_global == det_req.desc.zone_id[ITER_W-1:0]);
        assert (det_req.desc.global_iter < bound_of(det_req.desc.zone_id));
      end
      if (dec_req.start) begin
        assert (dec_req.desc.iter_global == dec_req.desc.zone_id[ITER_W-1:0]);
        assert (dec_req.desc.global_iter < bound_of(dec_req.desc.zone_id));
      end

      // Records report no more global iterations than the bound
      if (rec_valid) begin
        assert (rec.global_iters <= bound_of(rec.zone_id));
      end
    end
  end

  // Invariants of the buffer that carry the induction
  always_comb begin
    if (rst_n) begin
      assert (&dut.iter_ok);
      assert (dut.u_sched.det_slot < SLOT_IDX_W'(CFG.slots));
      assert (dut.u_sched.dec_slot < SLOT_IDX_W'(CFG.slots));
      assert (dut.u_sched.wr_slot < SLOT_IDX_W'(CFG.slots));
      for (int k = 0; k < CFG.slots; k++) begin
        assert (dut.u_sched.slot_desc[k].iter_global ==
                dut.u_sched.slot_desc[k].zone_id[ITER_W-1:0]);
        assert (dut.u_sched.slot_desc[k].global_iter == '0 ||
                dut.u_sched.slot_desc[k].global_iter < dut.u_sched.slot_desc[k].iter_global);
      end
      assert (dut.u_sched.open_desc.iter_global == dut.u_sched.open_desc.zone_id[ITER_W-1:0]);
      assert (dut.u_sched.cap_desc.iter_global == dut.u_sched.cap_desc.zone_id[ITER_W-1:0]);
      for (int q = 0; q < RECORDS; q++) begin
        assert (dut.u_recq.store[q].global_iters <= bound_of(dut.u_recq.store[q].zone_id));
      end
      for (int port = 0; port < 3; port++) begin
        if (dut.u_recq.stage_valid[port]) begin
          assert (dut.u_recq.stage_rec[port].global_iters <=
                  bound_of(dut.u_recq.stage_rec[port].zone_id));
        end
      end
      if (dut.u_sched.dec_orphan) begin
        assert (dut.u_sched.orphan_rec.global_iters < bound_of(dut.u_sched.orphan_rec.zone_id));
      end
    end
  end
`else
  // A sector that has used its last iteration gets no further pass or run
  always_comb begin
    if (rst_n && final_valid) begin
      if (det_req.start) begin
        assert (det_req.desc.seq != final_seq);
      end
      if (dec_req.start) begin
        assert (dec_req.desc.seq != final_seq);
      end
    end
  end
`endif

endmodule
