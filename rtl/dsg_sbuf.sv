// Four-sector buffer and iteration scheduler

// Assertions are disabled by the reset, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_sbuf
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE,
    parameter type cap_req_t = dsg_cap_req_t,
    parameter type cap_rsp_t = dsg_cap_rsp_t,
    parameter type det_req_t = dsg_det_req_t,
    parameter type det_rsp_t = dsg_det_rsp_t,
    parameter type dec_req_t = dsg_dec_req_t,
    parameter type dec_rsp_t = dsg_dec_rsp_t,
    parameter int unsigned BEATS = SLOT_BITS / CFG.lanes,
    parameter int unsigned LLR_DEPTH = BLOCK_COLS,
    parameter int unsigned RES_DEPTH = RES_WORDS,
    parameter int unsigned RECORD_DEPTH = RECORDS
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  dsg_set_t                             set,
    input  logic                                 set_load,
    input  cap_req_t                             cap_req,
    input  logic        [ CFG.lanes-1:0][EQ_W:0] cap_sample,
    output cap_rsp_t                             cap_rsp,
    output det_req_t                             det_req,
    input  det_rsp_t                             det_rsp,
    input  dsg_smp_rd_t                          det_smp_rd,
    output logic        [SMP_WORD_W-1:0]         det_smp_data,
    input  dsg_llr_rd_t                          det_ext_rd,
    output logic        [LLR_WORD_W-1:0]         det_ext_data,
    input  dsg_llr_wr_t                          det_chn_wr,
    output dec_req_t                             dec_req,
    input  dec_rsp_t                             dec_rsp,
    input  dsg_llr_rd_t                          dec_chn_rd,
    output logic        [LLR_WORD_W-1:0]         dec_chn_data,
    input  dsg_llr_wr_t                          dec_ext_wr,
    input  dsg_res_wr_t                          dec_res_wr,
    output logic                                 rec_valid,
    output dsg_rec_t                             rec,
    input  logic                                 rec_take,
    input  logic                                 rec_release,
    input  dsg_res_rd_t                          res_rd,
    output logic        [RES_WORD_W-1:0]         res_data,
    output logic                                 overrun_pulse
);
  // verilator lint_on SYNCASYNCNET

  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned RESULTS = CFG.results;
  localparam int unsigned FIN_PORTS = 3;
  localparam int unsigned QIDX_W_CHECK = $clog2(RECORD_DEPTH);
  localparam int unsigned ENTRY_SEL_W = (RESULTS > 1) ? $clog2(RESULTS) : 1;
  localparam int unsigned ENTRY_SPAN = 1 << ENTRY_SEL_W;
  localparam int unsigned SLOT_SPAN = 1 << SLOT_IDX_W;

  // Scheduler to record queue
  logic                                         open;
  logic                                         accept;
  logic     [       SEQ_W-1:0]                  accept_seq;
  logic                                         refuse;
  logic     [   FIN_PORTS-1:0]                  fin_valid;
  logic     [   FIN_PORTS-1:0][      SEQ_W-1:0] fin_seq;
  dsg_rec_t [   FIN_PORTS-1:0]                  fin_rec;
  logic                                         release_entry_valid;
  logic     [ ENTRY_IDX_W-1:0]                  release_entry;
  logic     [       SEQ_W-1:0]                  take_seq;
  logic     [RECORD_DEPTH-1:0]                  rec_done;
  logic     [RECORD_DEPTH-1:0]                  rec_open;
  logic     [RECORD_DEPTH-1:0]                  rec_data;
  logic     [RECORD_DEPTH-1:0][ENTRY_IDX_W-1:0] rec_entry;
  logic     [RECORD_DEPTH-1:0][      SEQ_W-1:0] rec_seq;
  logic     [   FIN_PORTS-1:0]                  stage_valid;
  logic     [   FIN_PORTS-1:0][      SEQ_W-1:0] stage_seq;
  dsg_rec_t [   FIN_PORTS-1:0]                  stage_rec;

  // Scheduler to memories
  logic                                         wr_on;
  logic     [  SLOT_IDX_W-1:0]                  wr_slot;
  logic     [       SLOTS-1:0]                  smp_writer;
  logic     [   SLOT_SPAN-1:0]                  smp_det;
  logic     [   SLOT_SPAN-1:0]                  llr_det;
  logic     [   SLOT_SPAN-1:0]                  llr_dec;
  logic     [     RESULTS-1:0]                  entry_dec;
  logic     [     RESULTS-1:0]                  entry_out;

  // Scheduler state for the checks
  logic                                         det_live;
  logic     [  SLOT_IDX_W-1:0]                  det_slot;
  logic                                         det_cancel_window;
  logic                                         dec_live;
  logic     [  SLOT_IDX_W-1:0]                  dec_slot;
  logic     [ ENTRY_IDX_W-1:0]                  dec_entry;
  logic                                         dec_orphan;
  logic     [       SEQ_W-1:0]                  dec_orphan_seq;
  logic     [       SLOTS-1:0]                  slot_busy;
  logic     [       SLOTS-1:0][      SEQ_W-1:0] slot_seq;
  logic     [       SLOTS-1:0][ENTRY_IDX_W-1:0] slot_entry;
  logic     [       SLOTS-1:0][     ITER_W-1:0] slot_global_iter;
  logic     [       SLOTS-1:0][     ITER_W-1:0] slot_iter_bound;
  logic                                         cap_holds;
  logic     [       SEQ_W-1:0]                  cap_seq;
  logic     [     RESULTS-1:0]                  entry_valid;
  logic                                         smp_wr_valid;

  dsg_sbuf_sched #(
      .CFG      (CFG),
      .cap_req_t(cap_req_t),
      .cap_rsp_t(cap_rsp_t),
      .det_req_t(det_req_t),
      .det_rsp_t(det_rsp_t),
      .dec_req_t(dec_req_t),
      .dec_rsp_t(dec_rsp_t)
  ) u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .set                (set),
      .set_load           (set_load),
      .cap_req            (cap_req),
      .cap_rsp            (cap_rsp),
      .det_req            (det_req),
      .det_rsp            (det_rsp),
      .dec_req            (dec_req),
      .dec_rsp            (dec_rsp),
      .open               (open),
      .accept             (accept),
      .accept_seq         (accept_seq),
      .refuse             (refuse),
      .fin_valid          (fin_valid),
      .fin_seq            (fin_seq),
      .fin_rec            (fin_rec),
      .release_entry_valid(release_entry_valid),
      .release_entry      (release_entry),
      .wr_on              (wr_on),
      .wr_slot            (wr_slot),
      .smp_writer         (smp_writer),
      .smp_det            (smp_det[SLOTS-1:0]),
      .llr_det            (llr_det[SLOTS-1:0]),
      .llr_dec            (llr_dec[SLOTS-1:0]),
      .entry_dec          (entry_dec),
      .entry_out          (entry_out),
      .det_live           (det_live),
      .det_slot           (det_slot),
      .det_cancel_window  (det_cancel_window),
      .dec_live           (dec_live),
      .dec_slot           (dec_slot),
      .dec_entry          (dec_entry),
      .dec_orphan         (dec_orphan),
      .dec_orphan_seq     (dec_orphan_seq),
      .slot_busy          (slot_busy),
      .slot_seq           (slot_seq),
      .slot_entry         (slot_entry),
      .slot_global_iter   (slot_global_iter),
      .slot_iter_bound    (slot_iter_bound),
      .cap_holds          (cap_holds),
      .cap_seq_held       (cap_seq),
      .entry_valid        (entry_valid)
  );

  dsg_sbuf_recq #(
      .FIN_PORTS(FIN_PORTS),
      .DEPTH    (RECORD_DEPTH)
  ) u_recq (
      .clk                (clk),
      .rst_n              (rst_n),
      .open               (open),
      .accept             (accept),
      .accept_seq         (accept_seq),
      .refuse             (refuse),
      .fin_valid          (fin_valid),
      .fin_seq            (fin_seq),
      .fin_rec            (fin_rec),
      .rec_valid          (rec_valid),
      .rec                (rec),
      .rec_take           (rec_take),
      .rec_release        (rec_release),
      .release_entry_valid(release_entry_valid),
      .release_entry      (release_entry),
      .take_seq           (take_seq),
      .rec_done           (rec_done),
      .rec_open           (rec_open),
      .rec_data           (rec_data),
      .rec_entry          (rec_entry),
      .rec_seq            (rec_seq),
      .stage_valid        (stage_valid),
      .stage_seq          (stage_seq),
      .stage_rec          (stage_rec)
  );


  dsg_sbuf_mem #(
      .CFG      (CFG),
      .BEATS    (BEATS),
      .LLR_DEPTH(LLR_DEPTH),
      .RES_DEPTH(RES_DEPTH)
  ) u_mem (
      .clk         (clk),
      .rst_n       (rst_n),
      .cap_first   (cap_req.first),
      .cap_beat    (cap_req.beat),
      .cap_last    (cap_req.last),
      .cap_sample  (cap_sample),
      .wr_on       (wr_on),
      .wr_slot     (wr_slot),
      .smp_writer  (smp_writer),
      .smp_det     (smp_det[SLOTS-1:0]),
      .llr_det     (llr_det[SLOTS-1:0]),
      .llr_dec     (llr_dec[SLOTS-1:0]),
      .entry_dec   (entry_dec),
      .entry_out   (entry_out),
      .det_smp_rd  (det_smp_rd),
      .det_smp_data(det_smp_data),
      .det_ext_rd  (det_ext_rd),
      .det_ext_data(det_ext_data),
      .det_chn_wr  (det_chn_wr),
      .dec_chn_rd  (dec_chn_rd),
      .dec_chn_data(dec_chn_data),
      .dec_ext_wr  (dec_ext_wr),
      .dec_res_wr  (dec_res_wr),
      .res_rd      (res_rd),
      .res_data    (res_data),
      .smp_wr_valid(smp_wr_valid)
  );

  assign overrun_pulse = refuse;

  // Invariants shared by the simulator checks and the proofs
  logic [SLOT_SPAN-1:0] det_owns_slot;
  logic [SLOT_SPAN-1:0] dec_owns_slot;
  logic [    SLOTS-1:0] wr_owns_slot;
  logic [    SLOTS-1:0] slot_owner_ok;
  logic [  RESULTS-1:0] entry_owner_ok;
  logic [  RESULTS-1:0] entry_free_ok;
  logic                 holders_ok;
  logic                 holders_distinct;
  logic                 requests_owned;
  logic                 order_ok;
  logic [    SLOTS-1:0] iter_ok;

  // Pad the slot masks to a power of two, so that a request's slot never selects past the end
  for (genvar k = SLOTS; k < SLOT_SPAN; k++) begin : g_slot_pad
    assign smp_det[k] = 1'b0;
    assign llr_det[k] = 1'b0;
    assign llr_dec[k] = 1'b0;
  end

  always_comb begin
    det_owns_slot = '0;
    dec_owns_slot = '0;
    for (int k = 0; k < SLOTS; k++) begin
      det_owns_slot[k] = det_live && (det_slot == SLOT_IDX_W'(k));
      dec_owns_slot[k] = dec_live && (dec_slot == SLOT_IDX_W'(k));
      wr_owns_slot[k] = (wr_on || smp_wr_valid) && (wr_slot == SLOT_IDX_W'(k));
      slot_owner_ok[k] = (!wr_owns_slot[k] || smp_writer[k]) &&
          (!det_owns_slot[k] || (smp_det[k] && llr_det[k])) &&
          (!dec_owns_slot[k] || llr_dec[k]) &&
          !(det_owns_slot[k] && dec_owns_slot[k]) &&
          !(smp_writer[k] && smp_det[k]) && !(llr_det[k] && llr_dec[k]);
      iter_ok[k] = !slot_busy[k] || (slot_global_iter[k] == '0) ||
          (slot_global_iter[k] < slot_iter_bound[k]);
    end
  end

  // Each entry is held by one slot or one draining run for the decoder, or by
  // one outstanding record for the output (finished or in the finish stage), or it is free. The checks are
  // written as pairs and existence rather than counts, which keeps the proof
  // engine fast.
  always_comb begin
    for (int e = 0; e < RESULTS; e++) begin
      logic dec_ref;
      logic out_ref;
      logic twice;
      dec_ref = dec_orphan && dec_entry == ENTRY_IDX_W'(e);
      out_ref = 1'b0;
      twice   = 1'b0;
      for (int k = 0; k < SLOTS; k++) begin
        if (slot_busy[k] && slot_entry[k] == ENTRY_IDX_W'(e)) begin
          twice   = twice | dec_ref;
          dec_ref = 1'b1;
        end
      end
      for (int q = 0; q < RECORD_DEPTH; q++) begin
        if (rec_open[q] && rec_done[q] && rec_data[q] && rec_entry[q] == ENTRY_IDX_W'(e)) begin
          twice   = twice | out_ref;
          out_ref = 1'b1;
        end
      end
      for (int port = 0; port < FIN_PORTS; port++) begin
        if (stage_valid[port] && stage_rec[port].has_data && stage_rec[port].entry == ENTRY_IDX_W'(e))
        begin
          twice   = twice | out_ref;
          out_ref = 1'b1;
        end
      end
      entry_owner_ok[e] = !twice && (dec_ref == entry_dec[e]) && (out_ref == entry_out[e]);
      entry_free_ok[e] = !(entry_dec[e] && entry_out[e]) && (!entry_out[e] || entry_valid[e]) &&
          (!(dec_live && dec_entry == ENTRY_IDX_W'(e)) || entry_dec[e]);
    end
  end

  // Every outstanding record that is not finished has exactly one holder: the
  // capture, one slot, a draining decoder run or the finish stage
  always_comb begin
    logic [QIDX_W_CHECK-1:0] index;
    logic held;
    index = '0;
    holders_ok = 1'b1;
    holders_distinct = 1'b1;
    if (cap_holds) begin
      index = cap_seq[QIDX_W_CHECK-1:0];
      if (!rec_open[index] || rec_done[index] || rec_seq[index] != cap_seq) begin
        holders_ok = 1'b0;
      end
    end
    if (dec_orphan) begin
      index = dec_orphan_seq[QIDX_W_CHECK-1:0];
      if (!rec_open[index] || rec_done[index] || rec_seq[index] != dec_orphan_seq) begin
        holders_ok = 1'b0;
      end
      if (cap_holds && cap_seq == dec_orphan_seq) begin
        holders_distinct = 1'b0;
      end
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (slot_busy[k]) begin
        index = slot_seq[k][QIDX_W_CHECK-1:0];
        if (!rec_open[index] || rec_done[index] || rec_seq[index] != slot_seq[k]) begin
          holders_ok = 1'b0;
        end
        if ((cap_holds && cap_seq == slot_seq[k]) || (dec_orphan && dec_orphan_seq == slot_seq[k]))
        begin
          holders_distinct = 1'b0;
        end
        for (int j = k + 1; j < SLOTS; j++) begin
          if (slot_busy[j] && slot_seq[j] == slot_seq[k]) begin
            holders_distinct = 1'b0;
          end
        end
      end
    end
    for (int port = 0; port < FIN_PORTS; port++) begin
      if (stage_valid[port]) begin
        index = stage_seq[port][QIDX_W_CHECK-1:0];
        if (!rec_open[index] || rec_done[index] || rec_seq[index] != stage_seq[port]) begin
          holders_ok = 1'b0;
        end
        if ((cap_holds && cap_seq == stage_seq[port]) ||
            (dec_orphan && dec_orphan_seq == stage_seq[port])) begin
          holders_distinct = 1'b0;
        end
        for (int k = 0; k < SLOTS; k++) begin
          if (slot_busy[k] && slot_seq[k] == stage_seq[port]) begin
            holders_distinct = 1'b0;
          end
        end
      end
    end
    for (int q = 0; q < RECORD_DEPTH; q++) begin
      held = (cap_holds && cap_seq == rec_seq[q]) || (dec_orphan && dec_orphan_seq == rec_seq[q]);
      for (int k = 0; k < SLOTS; k++) begin
        held = held || (slot_busy[k] && slot_seq[k] == rec_seq[q]);
      end
      for (int port = 0; port < FIN_PORTS; port++) begin
        held = held || (stage_valid[port] && stage_seq[port] == rec_seq[q]);
      end
      if (rec_open[q] && !rec_done[q] && !held) begin
        holders_ok = 1'b0;
      end
    end
  end

  // Memory requests come only from the owner of the part they touch
  logic [ENTRY_SPAN-1:0] entry_dec_span;
  logic [ENTRY_SPAN-1:0] entry_out_span;

  assign entry_dec_span = ENTRY_SPAN'(entry_dec);
  assign entry_out_span = ENTRY_SPAN'(entry_out);

  always_comb begin
    requests_owned = 1'b1;
    if (det_smp_rd.valid && !det_cancel_window &&
        !(det_owns_slot[det_smp_rd.slot] && smp_det[det_smp_rd.slot])) begin
      requests_owned = 1'b0;
    end
    if (det_ext_rd.valid && !det_cancel_window &&
        !(det_owns_slot[det_ext_rd.slot] && llr_det[det_ext_rd.slot])) begin
      requests_owned = 1'b0;
    end
    if (det_chn_wr.valid && !det_cancel_window &&
        !(det_owns_slot[det_chn_wr.slot] && llr_det[det_chn_wr.slot])) begin
      requests_owned = 1'b0;
    end
    if (dec_chn_rd.valid && !(dec_owns_slot[dec_chn_rd.slot] && llr_dec[dec_chn_rd.slot])) begin
      requests_owned = 1'b0;
    end
    if (dec_ext_wr.valid && !(dec_owns_slot[dec_ext_wr.slot] && llr_dec[dec_ext_wr.slot])) begin
      requests_owned = 1'b0;
    end
    if (dec_res_wr.valid && !(dec_live && dec_res_wr.entry == dec_entry &&
        entry_dec_span[ENTRY_SEL_W'(dec_entry)])) begin
      requests_owned = 1'b0;
    end
    if (res_rd.valid && !entry_out_span[ENTRY_SEL_W'(res_rd.entry)]) begin
      requests_owned = 1'b0;
    end
  end

  assign order_ok = !rec_valid || (rec.seq == take_seq);

`ifndef SYNTHESIS
  for (genvar k = 0; k < SLOTS; k++) begin : g_slot_check
    slot_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) slot_owner_ok[k]);

    slot_iteration_bound :
    assert property (@(posedge clk) disable iff (!rst_n) iter_ok[k]);
  end

  for (genvar e = 0; e < RESULTS; e++) begin : g_entry_check
    entry_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) entry_owner_ok[e] && entry_free_ok[e]);
  end

  record_one_holder :
  assert property (@(posedge clk) disable iff (!rst_n) holders_ok && holders_distinct);

  memory_request_owned :
  assert property (@(posedge clk) disable iff (!rst_n) requests_owned);

  records_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  take_advances :
  assert property (@(posedge clk) disable iff (!rst_n) rec_take |=> take_seq == $past(
      take_seq
  ) + SEQ_W'(1));
`endif

`ifdef FORMAL
  // The same invariants in the form the proof engine reads
  always_comb begin
    if (rst_n) begin
      assert (&slot_owner_ok);
      assert (&iter_ok);
      assert (&entry_owner_ok);
      assert (&entry_free_ok);
      assert (holders_ok);
      assert (holders_distinct);
      assert (requests_owned);
      assert (order_ok);
    end
  end
`endif

endmodule
