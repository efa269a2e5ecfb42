// Slot and entry ownership, capture control and iteration scheduler

module dsg_sbuf_sched
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE,
    parameter type cap_req_t = dsg_cap_req_t,
    parameter type cap_rsp_t = dsg_cap_rsp_t,
    parameter type det_req_t = dsg_det_req_t,
    parameter type det_rsp_t = dsg_det_rsp_t,
    parameter type dec_req_t = dsg_dec_req_t,
    parameter type dec_rsp_t = dsg_dec_rsp_t,
    localparam int unsigned SLOTS = CFG.slots,
    localparam int unsigned RESULTS = CFG.results,
    localparam int unsigned FIN_PORTS = 3
) (
    input  logic     clk,
    input  logic     rst_n,
    input  dsg_set_t set,
    input  logic     set_load,
    input  cap_req_t cap_req,
    output cap_rsp_t cap_rsp,
    output det_req_t det_req,
    input  det_rsp_t det_rsp,
    output dec_req_t dec_req,
    input  dec_rsp_t dec_rsp,

    // Record queue
    output logic                                  open,
    input  logic                                  accept,
    input  logic     [      SEQ_W-1:0]            accept_seq,
    input  logic                                  refuse,
    output logic     [  FIN_PORTS-1:0]            fin_valid,
    output logic     [  FIN_PORTS-1:0][SEQ_W-1:0] fin_seq,
    output dsg_rec_t [  FIN_PORTS-1:0]            fin_rec,
    input  logic                                  release_entry_valid,
    input  logic     [ENTRY_IDX_W-1:0]            release_entry,

    // Owners seen by the memories
    output logic                  wr_on,
    output logic [SLOT_IDX_W-1:0] wr_slot,
    output logic [     SLOTS-1:0] smp_writer,
    output logic [     SLOTS-1:0] smp_det,
    output logic [     SLOTS-1:0] llr_det,
    output logic [     SLOTS-1:0] llr_dec,
    output logic [   RESULTS-1:0] entry_dec,
    output logic [   RESULTS-1:0] entry_out,

    // State seen by the checks
    output logic                                    det_live,
    output logic [ SLOT_IDX_W-1:0]                  det_slot,
    output logic                                    det_cancel_window,
    output logic                                    dec_live,
    output logic [ SLOT_IDX_W-1:0]                  dec_slot,
    output logic [ENTRY_IDX_W-1:0]                  dec_entry,
    output logic                                    dec_orphan,
    output logic [      SEQ_W-1:0]                  dec_orphan_seq,
    output logic [      SLOTS-1:0]                  slot_busy,
    output logic [      SLOTS-1:0][      SEQ_W-1:0] slot_seq,
    output logic [      SLOTS-1:0][ENTRY_IDX_W-1:0] slot_entry,
    output logic [      SLOTS-1:0][     ITER_W-1:0] slot_global_iter,
    output logic [      SLOTS-1:0][     ITER_W-1:0] slot_iter_bound,
    output logic                                    cap_holds,
    output logic [      SEQ_W-1:0]                  cap_seq_held,
    output logic [    RESULTS-1:0]                  entry_valid
);

  typedef enum logic [2:0] {
    SLOT_EMPTY    = 3'd0,
    SLOT_CAPTURE  = 3'd1,
    SLOT_WAIT_DET = 3'd2,
    SLOT_ON_DET   = 3'd3,
    SLOT_WAIT_DEC = 3'd4,
    SLOT_ON_DEC   = 3'd5
  } slot_state_e;

  typedef enum logic [1:0] {
    CAP_IDLE  = 2'd0,
    CAP_OPEN  = 2'd1,
    CAP_WRITE = 2'd2,
    CAP_DROP  = 2'd3
  } cap_phase_e;

  typedef enum logic [1:0] {
    ENTRY_FREE = 2'd0,
    ENTRY_DEC  = 2'd1,
    ENTRY_OUT  = 2'd2
  } entry_owner_e;

  localparam int unsigned ENTRY_SEL_W = (RESULTS > 1) ? $clog2(RESULTS) : 1;
  localparam int unsigned ENTRY_SPAN = 1 << ENTRY_SEL_W;
  localparam int unsigned SLOT_SPAN = 1 << SLOT_IDX_W;
  localparam int unsigned FIN_CAP = 0;
  localparam int unsigned FIN_DEC = 1;
  localparam int unsigned FIN_RECLAIM = 2;
  localparam int unsigned QUIET_W = 2;

  // Record of the sector held by the writer or a slot
  typedef struct packed {
    dsg_rd_info_t      rd_info;
    logic              sm2_framed;
    logic              sums_applied;
    logic              converged;
    logic [ITER_W-1:0] local_iters;
  } sector_info_t;

  slot_state_e  [      SLOTS-1:0] slot_state;
  dsg_det_req_t                   det_out;
  dsg_dec_req_t                   dec_out;
  logic         [      SLOTS-1:0] slot_drain;
  dsg_desc_t    [      SLOTS-1:0] slot_desc;
  sector_info_t [      SLOTS-1:0] slot_info;
  entry_owner_e [    RESULTS-1:0] entry_owner;

  cap_phase_e                     cap_phase;
  dsg_desc_t                      open_desc;
  dsg_desc_t                      cap_desc;
  logic                           cap_sm2;
  logic         [ENTRY_IDX_W-1:0] cap_entry;
  logic         [      SEQ_W-1:0] cap_seq;
  logic                           finish_pend;

  logic                           det_active;
  logic         [    QUIET_W-1:0] det_quiet;
  logic                           dec_active;
  dsg_rec_t                       orphan_rec;
  logic                           reload_pend;
  logic                           reload_carry;
  logic                           reload_back;
  logic                           reload_lost;

  // Per-slot views
  for (genvar k = 0; k < SLOTS; k++) begin : g_slot_view
    assign slot_busy[k] = slot_state[k] != SLOT_EMPTY;
    assign slot_seq[k] = slot_desc[k].seq;
    assign slot_global_iter[k] = slot_desc[k].global_iter;
    assign slot_iter_bound[k] = slot_desc[k].iter_global;
    assign smp_writer[k] = slot_state[k] == SLOT_CAPTURE;
    assign smp_det[k] = slot_state[k] inside {SLOT_WAIT_DET, SLOT_ON_DET, SLOT_WAIT_DEC, SLOT_ON_DEC};
    assign llr_dec[k] = slot_drain[k] || (slot_state[k] inside {SLOT_WAIT_DEC, SLOT_ON_DEC});
    assign llr_det[k] = !slot_drain[k] &&
        (slot_state[k] inside {SLOT_CAPTURE, SLOT_WAIT_DET, SLOT_ON_DET});
  end

  // Pad the slot arrays to a power of two for reads by index
  slot_state_e  [SLOT_SPAN-1:0]                  state_span;
  dsg_desc_t    [SLOT_SPAN-1:0]                  desc_span;
  sector_info_t [SLOT_SPAN-1:0]                  info_span;
  logic         [SLOT_SPAN-1:0][ENTRY_IDX_W-1:0] entry_span;

  assign state_span = (SLOT_SPAN * $bits(slot_state_e))'(slot_state);
  assign desc_span  = (SLOT_SPAN * $bits(dsg_desc_t))'(slot_desc);
  assign info_span  = (SLOT_SPAN * $bits(sector_info_t))'(slot_info);
  assign entry_span = (SLOT_SPAN * ENTRY_IDX_W)'(slot_entry);

  for (genvar e = 0; e < RESULTS; e++) begin : g_entry_view
    assign entry_dec[e] = entry_owner[e] == ENTRY_DEC;
    assign entry_out[e] = entry_owner[e] == ENTRY_OUT;
  end

  // Events of this clock
  logic                   cap_open_now;
  logic      [ SEQ_W-1:0] cap_seq_now;
  dsg_desc_t              cap_desc_now;
  logic                   close_open;
  logic                   close_write;
  logic                   first_now;
  logic                   det_done;
  logic                   dec_done;
  logic                   dec_done_slot;
  logic      [ITER_W-1:0] dec_gi_next;
  logic                   dec_finish;

  assign cap_open_now = (cap_phase == CAP_OPEN) || accept;
  assign cap_seq_now = accept ? accept_seq : cap_seq;
  assign cap_desc_now = accept ? open_desc : cap_desc;
  assign close_open = cap_req.close && cap_open_now;
  assign close_write = cap_req.close && (cap_phase == CAP_WRITE);
  assign first_now = cap_req.first && cap_open_now;

  assign det_done = det_active && det_rsp.done;
  assign dec_done = dec_active && dec_rsp.done;
  assign dec_done_slot = dec_done && !dec_orphan;
  assign dec_gi_next = desc_span[dec_slot].global_iter + ITER_W'(1);
  assign dec_finish = dec_done_slot &&
      (dec_rsp.converged || (dec_gi_next >= desc_span[dec_slot].iter_global));

  // Pad to a power of two, so that no index reads past the end
  logic [ENTRY_SPAN-1:0] valid_now;

  always_comb begin
    valid_now = ENTRY_SPAN'(entry_valid);
    if (dec_done && !dec_rsp.aborted) begin
      valid_now[ENTRY_SEL_W'(dec_entry)] = 1'b1;
    end
  end

  // Allocation at the first beat
  logic         [      SLOTS-1:0] free_mask;
  logic         [      SLOTS-1:0] victim_mask;
  logic                           slot_any;
  logic                           victim_any;
  logic                           entry_any;
  logic         [ENTRY_IDX_W-1:0] entry_pick;
  logic                           alloc_ok;
  logic                           reclaim;
  logic         [ SLOT_IDX_W-1:0] alloc_slot;
  logic         [ SLOT_IDX_W-1:0] free_slot;
  logic         [ SLOT_IDX_W-1:0] victim;
  logic         [ SLOT_IDX_W-1:0] victim_next;
  logic                           victim_finishing;
  logic                           victim_on_dec;
  logic                           victim_on_det;
  logic                           victim_has_data;
  logic         [     ITER_W-1:0] victim_iters;
  sector_info_t                   victim_info;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      free_mask[k] = slot_state[k] == SLOT_EMPTY;
      victim_mask[k] = slot_state[k] inside {SLOT_WAIT_DET, SLOT_ON_DET, SLOT_WAIT_DEC, SLOT_ON_DEC};
    end
    entry_pick = '0;
    entry_any  = 1'b0;
    for (int e = RESULTS - 1; e >= 0; e--) begin
      if (entry_owner[e] == ENTRY_FREE) begin
        entry_pick = ENTRY_IDX_W'(e);
        entry_any  = 1'b1;
      end
    end
  end

  assign slot_any = |free_mask;
  assign alloc_ok = first_now && entry_any && (slot_any || victim_any);
  assign reclaim = alloc_ok && !slot_any;
  assign alloc_slot = slot_any ? free_slot : victim;

  // Victim seen after this clock's completions
  assign victim_finishing = dec_finish && (dec_slot == victim);
  assign victim_on_dec = (state_span[victim] == SLOT_ON_DEC) && !dec_done_slot;
  assign victim_on_det = (state_span[victim] == SLOT_ON_DET) && !det_done;
  assign victim_has_data = valid_now[ENTRY_SEL_W'(entry_span[victim])];
  assign victim_iters = (dec_done_slot && dec_slot == victim) ? dec_gi_next :
      desc_span[victim].global_iter;

  always_comb begin
    victim_info = info_span[victim];
    if (dec_done_slot && dec_slot == victim) begin
      victim_info.converged   = dec_rsp.converged;
      victim_info.local_iters = dec_rsp.local_iters;
    end
    if (det_done && det_slot == victim && desc_span[victim].global_iter == '0) begin
      victim_info.sums_applied = det_rsp.sums_applied;
    end
  end

  // Records finished this clock
  always_comb begin
    fin_valid = '0;
    fin_seq = '0;
    fin_rec = '0;

    fin_valid[FIN_CAP] = close_open || close_write || (first_now && !alloc_ok);
    fin_seq[FIN_CAP] = cap_seq_now;
    fin_rec[FIN_CAP].seq = cap_seq_now;
    fin_rec[FIN_CAP].zone_id = cap_desc_now.zone_id;
    fin_rec[FIN_CAP].reason = cap_req.close ? cap_req.reason : END_NO_SLOT;
    fin_rec[FIN_CAP].sm2_framed = cap_req.close ? (close_write && cap_sm2) : cap_req.sm2_framed;
    fin_rec[FIN_CAP].rd_info = cap_req.rd_info;

    fin_valid[FIN_DEC] = dec_finish || (dec_done && dec_orphan);
    if (dec_orphan) begin
      fin_seq[FIN_DEC] = orphan_rec.seq;
      fin_rec[FIN_DEC] = orphan_rec;
      fin_rec[FIN_DEC].has_data = valid_now[ENTRY_SEL_W'(dec_entry)];
      fin_rec[FIN_DEC].partial = valid_now[ENTRY_SEL_W'(dec_entry)];
      fin_rec[FIN_DEC].reason = valid_now[ENTRY_SEL_W'(dec_entry)] ? END_OK : END_RECLAIMED;
      if (!dec_rsp.aborted) begin
        fin_rec[FIN_DEC].converged = dec_rsp.converged;
        fin_rec[FIN_DEC].local_iters = dec_rsp.local_iters;
        fin_rec[FIN_DEC].global_iters = orphan_rec.global_iters + ITER_W'(1);
      end
    end else begin
      fin_seq[FIN_DEC] = desc_span[dec_slot].seq;
      fin_rec[FIN_DEC].seq = desc_span[dec_slot].seq;
      fin_rec[FIN_DEC].zone_id = desc_span[dec_slot].zone_id;
      fin_rec[FIN_DEC].has_data = 1'b1;
      fin_rec[FIN_DEC].entry = dec_entry;
      fin_rec[FIN_DEC].reason = END_OK;
      fin_rec[FIN_DEC].sm2_framed = info_span[dec_slot].sm2_framed;
      fin_rec[FIN_DEC].converged = dec_rsp.converged;
      fin_rec[FIN_DEC].sums_applied = info_span[dec_slot].sums_applied;
      fin_rec[FIN_DEC].rd_info = info_span[dec_slot].rd_info;
      fin_rec[FIN_DEC].global_iters = dec_gi_next;
      fin_rec[FIN_DEC].local_iters = dec_rsp.local_iters;
    end

    fin_valid[FIN_RECLAIM] = reclaim && !victim_finishing && !victim_on_dec;
    fin_seq[FIN_RECLAIM] = desc_span[victim].seq;
    fin_rec[FIN_RECLAIM].seq = desc_span[victim].seq;
    fin_rec[FIN_RECLAIM].zone_id = desc_span[victim].zone_id;
    fin_rec[FIN_RECLAIM].has_data = victim_has_data;
    fin_rec[FIN_RECLAIM].entry = entry_span[victim];
    fin_rec[FIN_RECLAIM].reason = victim_has_data ? END_OK : END_RECLAIMED;
    fin_rec[FIN_RECLAIM].sm2_framed = victim_info.sm2_framed;
    fin_rec[FIN_RECLAIM].converged = victim_info.converged;
    fin_rec[FIN_RECLAIM].partial = victim_has_data;
    fin_rec[FIN_RECLAIM].sums_applied = victim_info.sums_applied;
    fin_rec[FIN_RECLAIM].global_iters = victim_iters;
    fin_rec[FIN_RECLAIM].local_iters = victim_info.local_iters;
    fin_rec[FIN_RECLAIM].rd_info = victim_info.rd_info;
  end


  // Grants to the detector and the decoder
  logic [     SLOTS-1:0] det_ready;
  logic [     SLOTS-1:0] dec_ready;
  logic [     SLOTS-1:0] det_first;
  logic [     SLOTS-1:0] dec_first;
  logic [     SLOTS-1:0] first_wait;
  logic                  first_pending;
  logic                  det_grant;
  logic                  dec_grant;
  logic [SLOT_IDX_W-1:0] det_grant_slot;
  logic [SLOT_IDX_W-1:0] dec_grant_slot;

  always_comb begin
    first_pending = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      det_ready[k] = (slot_state[k] == SLOT_WAIT_DET) && !slot_drain[k];
      dec_ready[k] = slot_state[k] == SLOT_WAIT_DEC;
      det_first[k] = det_ready[k] && (slot_desc[k].global_iter == '0);
      dec_first[k] = dec_ready[k] && (slot_desc[k].global_iter == '0);
      first_wait[k] = (slot_state[k] == SLOT_WAIT_DET) && (slot_desc[k].global_iter == '0);
      first_pending = first_pending || (slot_state[k] == SLOT_CAPTURE) ||
          ((slot_state[k] == SLOT_WAIT_DET) && (slot_desc[k].global_iter == '0));
    end
  end

  // Take the decoder's busy from a register, so that no decoder port reaches the grant. A done masks
  // it, because the decoder lowers busy in the clock after its done.
  logic dec_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_busy_q <= 1'b0;
    end else begin
      dec_busy_q <= dec_rsp.busy && !dec_rsp.done;
    end
  end

  // Free slot, reclaim victim and grants
  dsg_sbuf_order #(
      .SLOTS(SLOTS)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_seq      (slot_seq),
      .free_mask     (free_mask),
      .victim_mask   (victim_mask),
      .det_ready     (det_ready),
      .dec_ready     (dec_ready),
      .det_first     (det_first),
      .dec_first     (dec_first),
      .first_wait    (first_wait),
      .first_pending (first_pending),
      .det_idle      (!det_active && !det_rsp.busy && (det_quiet == '0)),
      .dec_idle      (!dec_active && !dec_busy_q),
      .det_done      (det_done),
      .alloc_now     (cap_req.first),
      .free_slot     (free_slot),
      .victim        (victim),
      .victim_any    (victim_any),
      .victim_next   (victim_next),
      .det_grant     (det_grant),
      .det_grant_slot(det_grant_slot),
      .dec_grant     (dec_grant),
      .dec_grant_slot(dec_grant_slot)
  );

  // Descriptor sampled at open, which reads only the back-end fields of the set
  // verilator lint_off UNUSEDSIGNAL
  function automatic dsg_desc_t desc_from_set(input dsg_set_t zone_set);
    dsg_desc_t desc;
    desc = '0;
    desc.zone_id = zone_set.zone_id;
    desc.target_g0 = zone_set.zone.target_g0;
    desc.target_g1 = zone_set.zone.target_g1;
    desc.target_g2 = zone_set.zone.target_g2;
    desc.det_level = zone_set.zone.det_level;
    desc.det_var_init = zone_set.zone.det_var_init;
    desc.det_mu_coef = zone_set.zone.det_mu_coef;
    desc.det_mu_level = zone_set.zone.det_mu_level;
    desc.det_mu_var = zone_set.zone.det_mu_var;
    desc.det_llr_scale = zone_set.zone.det_llr_scale;
    desc.det_np_enable = zone_set.zone.det_np_enable;
    desc.det_level_adapt = zone_set.zone.det_level_adapt;
    desc.iter_local = zone_set.zone.iter_local;
    desc.iter_global = zone_set.zone.iter_global;
    desc.ldpc_offset = zone_set.zone.ldpc_offset;
    desc.sm_tail = zone_set.glb.sm2[3:0];
    return desc;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Capture, slot and entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_phase <= CAP_IDLE;
      open_desc <= '0;
      cap_desc <= '0;
      cap_seq <= '0;
      cap_sm2 <= 1'b0;
      cap_entry <= '0;
      wr_slot <= '0;
      finish_pend <= 1'b0;
      slot_state <= {SLOTS{SLOT_EMPTY}};
      slot_drain <= '0;
      slot_desc <= '0;
      slot_info <= '0;
      slot_entry <= '0;
      entry_owner <= {RESULTS{ENTRY_FREE}};
      entry_valid <= '0;
      det_active <= 1'b0;
      det_slot <= '0;
      det_quiet <= '0;
      det_out <= '0;
      dec_active <= 1'b0;
      dec_slot <= '0;
      dec_entry <= '0;
      dec_orphan <= 1'b0;
      orphan_rec <= '0;
      dec_out <= '0;
    end else begin
      det_out.start  <= 1'b0;
      det_out.cancel <= 1'b0;
      dec_out.start  <= 1'b0;
      dec_out.cancel <= 1'b0;
      if (det_quiet != '0) begin
        det_quiet <= det_quiet - QUIET_W'(1);
      end

      // Open and accept
      if (cap_req.open) begin
        open_desc <= desc_from_set(set);
        open_desc.reload <= reload_pend || set_load || reload_back;
      end
      if (accept) begin
        cap_phase <= CAP_OPEN;
        cap_seq   <= accept_seq;
        cap_desc  <= open_desc;
      end

      // Close before or during the beats
      if (close_open) begin
        cap_phase <= CAP_IDLE;
      end
      if (close_write) begin
        cap_phase <= CAP_IDLE;
        slot_state[wr_slot] <= SLOT_EMPTY;
        entry_owner[cap_entry] <= ENTRY_FREE;
      end
      if (cap_req.close && cap_phase == CAP_DROP) begin
        cap_phase <= CAP_IDLE;
      end

      // Last beat, then the last word write
      if (cap_req.last && cap_phase == CAP_WRITE && !cap_req.close) begin
        cap_phase <= CAP_IDLE;
        finish_pend <= 1'b1;
        slot_info[wr_slot].rd_info <= cap_req.rd_info;
        slot_desc[wr_slot].no_sums <= cap_req.no_sums;
      end
      if (cap_req.last && cap_phase == CAP_DROP) begin
        cap_phase <= CAP_IDLE;
      end
      if (finish_pend) begin
        finish_pend <= 1'b0;
        slot_state[wr_slot] <= SLOT_WAIT_DET;
      end

      // Detector pass
      if (det_grant) begin
        det_active <= 1'b1;
        det_slot <= det_grant_slot;
        slot_state[det_grant_slot] <= SLOT_ON_DET;
        det_out.start <= 1'b1;
        det_out.slot <= det_grant_slot;
        det_out.desc <= desc_span[det_grant_slot];
        if (desc_span[det_grant_slot].global_iter == '0) begin
          det_out.desc.reload <= desc_span[det_grant_slot].reload || reload_carry;
        end
      end
      if (det_done) begin
        det_active <= 1'b0;
        slot_state[det_slot] <= SLOT_WAIT_DEC;
        if (desc_span[det_slot].global_iter == '0) begin
          slot_info[det_slot].sums_applied <= det_rsp.sums_applied;
        end
      end

      // Decoder run
      if (dec_grant) begin
        dec_active <= 1'b1;
        dec_slot <= dec_grant_slot;
        dec_entry <= entry_span[dec_grant_slot];
        slot_state[dec_grant_slot] <= SLOT_ON_DEC;
        dec_out.start <= 1'b1;
        dec_out.slot <= dec_grant_slot;
        dec_out.entry <= entry_span[dec_grant_slot];
        dec_out.desc <= desc_span[dec_grant_slot];
      end
      if (dec_done) begin
        dec_active <= 1'b0;
        dec_orphan <= 1'b0;
        if (!dec_rsp.aborted) begin
          entry_valid[ENTRY_SEL_W'(dec_entry)] <= 1'b1;
        end
        if (dec_orphan) begin
          slot_drain[dec_slot]   <= 1'b0;
          entry_owner[dec_entry] <= valid_now[ENTRY_SEL_W'(dec_entry)] ? ENTRY_OUT : ENTRY_FREE;
        end else if (dec_finish) begin
          slot_state[dec_slot]   <= SLOT_EMPTY;
          entry_owner[dec_entry] <= ENTRY_OUT;
        end else begin
          slot_state[dec_slot] <= SLOT_WAIT_DET;
          slot_desc[dec_slot].global_iter <= dec_gi_next;
          slot_info[dec_slot].converged <= dec_rsp.converged;
          slot_info[dec_slot].local_iters <= dec_rsp.local_iters;
        end
      end

      // Entry of a record that the host has sent
      if (release_entry_valid) begin
        entry_owner[release_entry] <= ENTRY_FREE;
      end

      // End the oldest iterating sector for the writer
      if (reclaim && !victim_finishing) begin
        if (victim_on_dec) begin
          dec_orphan <= 1'b1;
          dec_out.cancel <= 1'b1;
          slot_drain[victim] <= 1'b1;
          orphan_rec <= '0;
          orphan_rec.seq <= desc_span[victim].seq;
          orphan_rec.zone_id <= desc_span[victim].zone_id;
          orphan_rec.entry <= entry_span[victim];
          orphan_rec.sm2_framed <= victim_info.sm2_framed;
          orphan_rec.sums_applied <= victim_info.sums_applied;
          orphan_rec.converged <= victim_info.converged;
          orphan_rec.local_iters <= victim_info.local_iters;
          orphan_rec.rd_info <= victim_info.rd_info;
          orphan_rec.global_iters <= victim_iters;
        end else begin
          entry_owner[entry_span[victim]] <= victim_has_data ? ENTRY_OUT : ENTRY_FREE;
        end
        if (victim_on_det) begin
          det_active <= 1'b0;
          det_out.cancel <= 1'b1;
          det_quiet <= '1;
        end
      end

      // Allocate a slot and an entry at the first beat
      if (first_now) begin
        cap_sm2 <= cap_req.sm2_framed;
        if (alloc_ok) begin
          cap_phase <= CAP_WRITE;
          cap_entry <= entry_pick;
          wr_slot <= alloc_slot;
          slot_state[alloc_slot] <= SLOT_CAPTURE;
          slot_desc[alloc_slot] <= cap_desc_now;
          slot_desc[alloc_slot].seq <= cap_seq_now;
          slot_desc[alloc_slot].global_iter <= '0;
          slot_desc[alloc_slot].no_sums <= cap_req.no_sums;
          slot_entry[alloc_slot] <= entry_pick;
          slot_info[alloc_slot] <= '0;
          slot_info[alloc_slot].sm2_framed <= cap_req.sm2_framed;
          slot_info[alloc_slot].rd_info <= cap_req.rd_info;
          entry_owner[entry_pick] <= ENTRY_DEC;
          entry_valid[ENTRY_SEL_W'(entry_pick)] <= 1'b0;
        end else begin
          cap_phase <= CAP_DROP;
        end
      end
    end
  end

  // Reload marks
  // A sector dropped before its first pass starts hands its mark on: before it holds a slot to the
  // next open, and from a reclaimed slot to the next first pass, which is of a younger sector.
  assign reload_back = (refuse && open_desc.reload) ||
      ((close_open || (first_now && !alloc_ok)) && cap_desc_now.reload) ||
      (close_write && desc_span[wr_slot].reload);
  assign reload_lost = reclaim && !victim_finishing && (state_span[victim] == SLOT_WAIT_DET) &&
      (desc_span[victim].global_iter == '0) && desc_span[victim].reload;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_pend  <= 1'b1;
      reload_carry <= 1'b0;
    end else begin
      reload_pend <= !cap_req.open && (reload_pend || set_load || reload_back);
      if (reload_lost) begin
        reload_carry <= 1'b1;
      end else if (det_grant && desc_span[det_grant_slot].global_iter == '0) begin
        reload_carry <= 1'b0;
      end
    end
  end

  // Capture answers, one clock after the request
  logic alloc_ok_q;
  logic alloc_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ok_q   <= 1'b0;
      alloc_fail_q <= 1'b0;
    end else begin
      alloc_ok_q   <= alloc_ok;
      alloc_fail_q <= first_now && !alloc_ok;
    end
  end

  always_comb begin
    cap_rsp = '0;
    cap_rsp.accept = accept;
    cap_rsp.refuse = refuse;
    cap_rsp.alloc_ok = alloc_ok_q;
    cap_rsp.alloc_fail = alloc_fail_q;
  end

  assign open = cap_req.open;
  assign det_req = det_out;
  assign dec_req = dec_out;

  assign wr_on = (cap_phase == CAP_WRITE) || finish_pend;
  assign det_live = det_active;
  assign det_cancel_window = det_out.cancel;
  assign dec_live = dec_active;
  assign dec_orphan_seq = orphan_rec.seq;
  assign cap_holds = cap_open_now;
  assign cap_seq_held = cap_seq_now;

  // First passes start in gate order: no slot holds an older sector still captured or waiting for
  // its first pass when one starts
  logic first_in_order;

  always_comb begin
    logic [SEQ_W-1:0] age;
    first_in_order = 1'b1;
    for (int k = 0; k < SLOTS; k++) begin
      age = desc_span[det_grant_slot].seq - slot_desc[k].seq;
      if (det_grant && (desc_span[det_grant_slot].global_iter == '0) &&
          (SLOT_IDX_W'(k) != det_grant_slot) && !age[SEQ_W-1] && (age != '0) &&
          ((slot_state[k] == SLOT_CAPTURE) ||
           ((slot_state[k] == SLOT_WAIT_DET) && (slot_desc[k].global_iter == '0)))) begin
        first_in_order = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  first_pass_in_gate_order :
  assert property (@(posedge clk) disable iff (!rst_n) first_in_order);

  // Capture handshake
  answer_open :
  assert property (@(posedge clk) disable iff (!rst_n) cap_req.open |=> accept ^ refuse);

  answer_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_now |=> cap_rsp.alloc_ok ^ cap_rsp.alloc_fail);

  first_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) cap_req.first |-> cap_open_now);

  open_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    cap_req.open |-> (cap_phase == CAP_IDLE) && !accept);

  beat_only_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
    cap_req.beat && !cap_req.first |-> cap_phase inside {CAP_WRITE, CAP_DROP});

  // Unit handshakes
  det_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) det_out.start |-> !det_rsp.busy);

  // A detector may finish in the clock its cancel arrives, and that done is ignored
  det_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) det_rsp.done |-> det_active || det_out.cancel);

  dec_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) dec_rsp.done |-> dec_active);

  dec_idle_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) dec_rsp.done |=> !dec_rsp.busy);

  dec_writeback_owned :
  assert property (@(posedge clk) disable iff (!rst_n) dec_rsp.writeback |-> dec_active);

  dec_abort_only_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n) dec_done && dec_rsp.aborted |-> dec_orphan);

  // A carried mark goes out with the next first pass
  carry_with_first_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_grant && desc_span[det_grant_slot].global_iter == '0 && reload_carry |=>
      det_out.desc.reload);

  // Reclaim takes the oldest iterating sector of this clock
  victim_current :
  assert property (@(posedge clk) disable iff (!rst_n) reclaim |-> victim_any && victim == victim_next);

  // Iteration bound
  for (genvar k = 0; k < SLOTS; k++) begin : g_slot_check
    global_iter_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_busy[k] |-> slot_desc[k].global_iter < ITER_W'(slot_desc[k].iter_global) ||
        slot_desc[k].global_iter == '0);
  end
`endif

`ifdef FORMAL
  // The victim check in the form the proof engine reads
  always_comb begin
    if (rst_n) begin
      assert (!reclaim || (victim_any && victim == victim_next));
      assert (first_in_order);
    end
  end
`endif

endmodule
