// Proof harness for the sector buffer

module sbuf_formal
  import dsg_pkg::*;
(
    input logic              clk,
    input logic              load_in,
    input logic              open_in,
    input logic              first_in,
    input logic              close_in,
    input logic              sm2_in,
    input logic [ITER_W-1:0] iter_in,
    input logic              det_finish_in,
    input logic              det_sums_in,
    input logic              det_access_in,
    input logic [       1:0] det_kind_in,
    input logic              dec_writeback_in,
    input logic              dec_finish_in,
    input logic              dec_converged_in,
    input logic              dec_access_in,
    input logic [       1:0] dec_kind_in,
    input logic              take_in,
    input logic              read_in,
    input logic              send_in,
    input logic              release_in
);

  localparam dsg_cfg_t FCFG = '{
      lanes: 8,
      taps: 10,
      lms: LMS_FULL,
      engines: 16,
      slots: 2,
      results: 3,
      readers: 1
  };
  localparam int unsigned BEATS = 2;
  localparam int unsigned QUEUE = 4;
  localparam int unsigned CNT_W = 4;

  // Reset in the first clock only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Unit ports
  dsg_set_t                              set;
  dsg_cap_req_t                          cap_req;
  logic         [FCFG.lanes-1:0][EQ_W:0] cap_sample;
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
      .CFG         (FCFG),
      .BEATS       (BEATS),
      .LLR_DEPTH   (4),
      .RES_DEPTH   (4),
      .RECORD_DEPTH(QUEUE)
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

  // Zone set, free in every clock
  always_comb begin
    set = '0;
    set.valid = 1'b1;
    set.zone_id = '0;
    set.zone.iter_global = iter_in;
    cap_sample = '0;
  end

  // Capture source: open, wait for the answer, then close or send the beats
  typedef enum logic [1:0] {
    SRC_IDLE  = 2'd0,
    SRC_ASKED = 2'd1,
    SRC_OPEN  = 2'd2,
    SRC_BEATS = 2'd3
  } src_state_e;

  src_state_e             src_state;
  logic       [CNT_W-1:0] beat_count;

  always_comb begin
    cap_req = '0;
    case (src_state)
      SRC_IDLE: cap_req.open = open_in;
      SRC_OPEN: begin
        cap_req.first = first_in && !close_in;
        cap_req.beat = first_in && !close_in;
        cap_req.sm2_framed = sm2_in;
        cap_req.close = close_in;
        cap_req.reason = END_SYNC_TIMEOUT;
      end
      SRC_BEATS: begin
        cap_req.close  = close_in;
        cap_req.reason = END_GATE_DROP;
        cap_req.beat   = !close_in;
        cap_req.last   = !close_in && (beat_count == CNT_W'(BEATS - 1));
      end
      default:  ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_state  <= SRC_IDLE;
      beat_count <= '0;
    end else begin
      case (src_state)
        SRC_IDLE:  if (open_in) src_state <= SRC_ASKED;
        SRC_ASKED: src_state <= cap_rsp.accept ? SRC_OPEN : SRC_IDLE;
        SRC_OPEN: begin
          if (close_in) begin
            src_state <= SRC_IDLE;
          end else if (first_in) begin
            src_state  <= SRC_BEATS;
            beat_count <= CNT_W'(1);
          end
        end
        default: begin
          if (close_in || cap_req.last) begin
            src_state <= SRC_IDLE;
          end else begin
            beat_count <= beat_count + CNT_W'(1);
          end
        end
      endcase
    end
  end

  // Abstract detector: finishes after any number of clocks
  logic                  det_busy;
  logic [SLOT_IDX_W-1:0] det_slot;
  logic [    ITER_W-1:0] det_gi;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_busy <= 1'b0;
      det_slot <= '0;
      det_gi   <= '0;
    end else begin
      if (det_req.start) begin
        det_busy <= 1'b1;
        det_slot <= det_req.slot;
        det_gi   <= det_req.desc.global_iter;
      end else if (det_req.cancel || det_finish_in) begin
        det_busy <= 1'b0;
      end
    end
  end

  always_comb begin
    det_rsp = '0;
    det_rsp.busy = det_busy;
    det_rsp.done = det_busy && det_finish_in && !det_req.start;
    det_rsp.sums_applied = det_sums_in;
    det_smp_rd = '0;
    det_ext_rd = '0;
    det_chn_wr = '0;
    if (det_busy && det_access_in) begin
      det_smp_rd.valid = det_kind_in == 2'd0;
      det_smp_rd.slot  = det_slot;
      det_ext_rd.valid = (det_kind_in == 2'd1) && (det_gi != '0);
      det_ext_rd.slot  = det_slot;
      det_chn_wr.valid = det_kind_in == 2'd2;
      det_chn_wr.slot  = det_slot;
    end
  end

  // Abstract decoder: runs, may write back, finishes after any number of clocks
  typedef enum logic [1:0] {
    DEC_IDLE  = 2'd0,
    DEC_RUN   = 2'd1,
    DEC_WB    = 2'd2,
    DEC_ABORT = 2'd3
  } dec_state_e;

  dec_state_e                   dec_state;
  logic       [ SLOT_IDX_W-1:0] dec_slot;
  logic       [ENTRY_IDX_W-1:0] dec_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_state <= DEC_IDLE;
      dec_slot  <= '0;
      dec_entry <= '0;
    end else begin
      case (dec_state)
        DEC_IDLE: begin
          if (dec_req.start) begin
            dec_state <= DEC_RUN;
            dec_slot  <= dec_req.slot;
            dec_entry <= dec_req.entry;
          end
        end
        DEC_RUN: begin
          if (dec_req.cancel) begin
            dec_state <= DEC_ABORT;
          end else if (dec_writeback_in) begin
            dec_state <= DEC_WB;
          end
        end
        DEC_WB:  if (dec_finish_in) dec_state <= DEC_IDLE;
        default: dec_state <= DEC_IDLE;
      endcase
    end
  end

  always_comb begin
    dec_rsp = '0;
    dec_rsp.busy = dec_state != DEC_IDLE;
    dec_rsp.writeback = dec_state == DEC_WB;
    dec_rsp.done = (dec_state == DEC_WB && dec_finish_in) || (dec_state == DEC_ABORT);
    dec_rsp.aborted = dec_state == DEC_ABORT;
    dec_rsp.converged = dec_converged_in && (dec_state == DEC_WB);
    dec_rsp.local_iters = ITER_W'(1);
    dec_chn_rd = '0;
    dec_ext_wr = '0;
    dec_res_wr = '0;
    dec_chn_rd.slot = dec_slot;
    dec_ext_wr.slot = dec_slot;
    dec_res_wr.entry = dec_entry;
    dec_chn_rd.valid = (dec_state == DEC_RUN) && dec_access_in && !dec_req.cancel;
    dec_ext_wr.valid = (dec_state == DEC_WB) && dec_access_in && (dec_kind_in == 2'd0);
    dec_res_wr.valid = (dec_state == DEC_WB) && dec_access_in && (dec_kind_in == 2'd1);
  end

  // Output side: take a record, read its entry, send it, release it later
  logic                   out_busy;
  logic                   out_data;
  logic [ENTRY_IDX_W-1:0] out_entry;
  logic [        CNT_W:0] sent_unreleased;
  logic [      SEQ_W-1:0] expected_seq;
  logic [      SEQ_W-1:0] accepted;

  assign rec_take = take_in && rec_valid && !out_busy;
  assign rec_release = release_in && (sent_unreleased != '0);

  always_comb begin
    res_rd = '0;
    res_rd.valid = out_busy && out_data && read_in;
    res_rd.entry = out_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_busy <= 1'b0;
      out_data <= 1'b0;
      out_entry <= '0;
      sent_unreleased <= '0;
      expected_seq <= '0;
      accepted <= '0;
    end else begin
      if (rec_take) begin
        out_busy <= 1'b1;
        out_data <= rec.has_data;
        out_entry <= rec.entry;
        expected_seq <= expected_seq + SEQ_W'(1);
      end else if (out_busy && send_in && !read_in) begin
        out_busy <= 1'b0;
      end
      sent_unreleased <= sent_unreleased + (CNT_W + 1)'(out_busy && send_in && !read_in && !rec_take) -
          (CNT_W + 1)'(rec_release);
      if (cap_rsp.accept) begin
        accepted <= accepted + SEQ_W'(1);
      end
    end
  end

  // Records leave once, in sequence order, and only after their gate was accepted
  always_comb begin
    if (rst_n) begin
      assert (!rec_take || rec.seq == expected_seq);
      assert (!rec_valid || (SEQ_W'(rec.seq - expected_seq) == '0));
      assert (SEQ_W'(accepted - expected_seq) <= SEQ_W'(QUEUE));
      assert (!rec_valid || !rec.has_data || (rec.entry < ENTRY_IDX_W'(FCFG.results)));
      assert (!(cap_rsp.accept && cap_rsp.refuse));
      assert (!(cap_rsp.alloc_ok && cap_rsp.alloc_fail));
    end
  end

  // Grants follow the order: first passes and runs ahead of later ones, and with fewer than four
  // slots no later pass while a first pass is pending, except right after a pass ended
  logic [FCFG.slots-1:0] det_first_q;
  logic [FCFG.slots-1:0] dec_first_q;
  logic                  hold_q;
  logic                  det_started_later;
  logic                  dec_started_later;

  always_ff @(posedge clk) begin
    det_first_q <= dut.u_sched.det_first;
    dec_first_q <= dut.u_sched.dec_first;
    hold_q      <= dut.u_sched.first_pending && !dut.u_sched.u_order.det_ended;
  end

  assign det_started_later = det_req.start && (det_req.desc.global_iter != '0);
  assign dec_started_later = dec_req.start && (dec_req.desc.global_iter != '0);

  always_comb begin
    if (rst_n && started) begin
      assert (!det_started_later || (det_first_q == '0));
      assert (!dec_started_later || (dec_first_q == '0));
      assert (!det_started_later || !hold_q);
    end
  end

  // A mark held from a sector reclaimed before its first pass goes out with the next first pass
  logic carry_q;

  always_ff @(posedge clk) begin
    carry_q <= dut.u_sched.reload_carry;
  end

  always_comb begin
    if (rst_n && started) begin
      assert (!(det_req.start && det_req.desc.global_iter == '0 && carry_q) || det_req.desc.reload);
    end
  end

  // First passes start in gate order, which the detector's reload mark relies on
  logic             first_seen;
  logic [SEQ_W-1:0] first_seq;
  logic [SEQ_W-1:0] first_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_seen <= 1'b0;
      first_seq  <= '0;
    end else if (det_req.start && det_req.desc.global_iter == '0) begin
      first_seen <= 1'b1;
      first_seq  <= det_req.desc.seq;
    end
  end

  assign first_age = det_req.desc.seq - first_seq;

  always_comb begin
    if (rst_n && started) begin
      assert (!(det_req.start && det_req.desc.global_iter == '0 && first_seen) ||
              ((first_age != '0) && !first_age[SEQ_W-1]));
    end
  end

  // Scenarios the bounded proof must reach
  always_comb begin
    if (rst_n) begin
      cover (det_req.cancel);
      cover (dec_req.cancel);
      cover (rec_take && rec.partial);
      cover (rec_take && rec.reason == END_RECLAIMED);
      cover (rec_take && rec.has_data && !rec.partial);
      cover (cap_rsp.alloc_fail);
      cover (cap_rsp.refuse);
      cover (rec_release);
      cover (det_started_later);
      cover (dut.u_sched.u_order.hold_later && !det_req.start && !det_busy &&
             (dut.u_sched.det_ready != '0) && (dut.u_sched.det_first == '0));
      cover (dut.u_sched.reload_lost);
      cover (det_req.start && det_req.desc.global_iter == '0 && carry_q);
      cover (dut.u_sched.u_order.first_blocked && dut.u_sched.u_order.det_idle);
    end
  end

endmodule
