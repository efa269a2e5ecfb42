// Sector buffer cover points

module dsg_cover_sbuf
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input logic         clk,
    input logic         rst_n,
    input dsg_det_req_t det_req,
    input dsg_det_rsp_t det_rsp,
    input dsg_dec_req_t dec_req,
    input dsg_dec_rsp_t dec_rsp,
    input logic         rec_valid,
    input dsg_rec_t     rec,
    input logic         rec_take
);

  localparam int unsigned SLOTS = CFG.slots;

  logic                  rec_out;
  logic                  det_start;
  logic                  dec_start;
  logic                  det_outstanding;
  logic [           1:0] wait_clocks;
  logic [     SLOTS-1:0] later_ready;
  logic [     SLOTS-1:0] held;
  logic [SLOT_IDX_W-1:0] dec_slot;
  logic [    ITER_W-1:0] dec_iter;
  logic [    ITER_W-1:0] dec_limit;
  logic                  dec_returns;

  assign rec_out = rst_n && rec_valid && rec_take;
  assign det_start = rst_n && det_req.start && !det_req.cancel;
  assign dec_start = rst_n && dec_req.start && !dec_req.cancel;

  // Find a decoder run that hands its sector back to the detector
  assign dec_returns = dec_rsp.done && !dec_rsp.aborted && !dec_rsp.converged &&
      (ITER_W'(dec_iter + 1'b1) < ((dec_limit == '0) ? ITER_W'(1) : dec_limit));

  // Track ready later passes and an idle detector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_outstanding <= 1'b0;
      wait_clocks     <= '0;
      later_ready     <= '0;
      held            <= '0;
      dec_slot        <= '0;
      dec_iter        <= '0;
      dec_limit       <= '0;
    end else begin
      if (det_start) begin
        det_outstanding <= 1'b1;
      end else if (det_rsp.done || det_req.cancel) begin
        det_outstanding <= 1'b0;
      end
      if (!det_outstanding && !det_rsp.busy && !det_req.start && |later_ready) begin
        wait_clocks <= (wait_clocks == 2'd3) ? wait_clocks : wait_clocks + 1'b1;
      end else begin
        wait_clocks <= '0;
      end

      if (dec_start) begin
        dec_slot  <= dec_req.slot;
        dec_iter  <= dec_req.desc.global_iter;
        dec_limit <= dec_req.desc.iter_global;
      end
      if (dec_returns) begin
        later_ready[dec_slot] <= 1'b1;
      end

      // Mark later passes that waited on an idle detector for a first pass
      if (det_start && det_req.desc.global_iter == '0 && wait_clocks >= 2'd2) begin
        held <= held | later_ready;
      end
      if (det_start) begin
        later_ready[det_req.slot] <= 1'b0;
      end
      if (det_start && (det_req.desc.global_iter != '0 || wait_clocks < 2'd2)) begin
        held[det_req.slot] <= 1'b0;
      end
    end
  end

  // Record end reasons
  record_end_ok :
  cover property (@(posedge clk) rec_out && rec.reason == END_OK);
  record_end_no_tone :
  cover property (@(posedge clk) rec_out && rec.reason == END_NO_TONE);
  record_end_sync_timeout :
  cover property (@(posedge clk) rec_out && rec.reason == END_SYNC_TIMEOUT);
  record_end_gate_drop :
  cover property (@(posedge clk) rec_out && rec.reason == END_GATE_DROP);
  record_end_no_zone :
  cover property (@(posedge clk) rec_out && rec.reason == END_NO_ZONE);
  record_end_no_slot :
  cover property (@(posedge clk) rec_out && rec.reason == END_NO_SLOT);
  record_end_reclaimed :
  cover property (@(posedge clk) rec_out && rec.reason == END_RECLAIMED);
  record_end_both_gates :
  cover property (@(posedge clk) rec_out && rec.reason == END_ABORTED);

  // Reclaim with the data of a complete global iteration
  reclaim_partial :
  cover property (@(posedge clk) rec_out && rec.partial);

  // Grant kinds
  grant_first_pass :
  cover property (@(posedge clk) det_start && det_req.desc.global_iter == '0);
  grant_later_pass :
  cover property (@(posedge clk) det_start && det_req.desc.global_iter != '0);
  grant_first_run :
  cover property (@(posedge clk) dec_start && dec_req.desc.global_iter == '0);
  grant_later_run :
  cover property (@(posedge clk) dec_start && dec_req.desc.global_iter != '0);

  // Later pass granted after it was held behind a first pass
  if (SLOTS < 4) begin : g_hold
    later_pass_held :
    cover property (@(posedge clk) det_start && det_req.desc.global_iter != '0 &&
                    held[det_req.slot]);
  end

  // Global iterations of a sector in the large build
  if (CFG == DSG_LARGE) begin : g_large
    global_iters_1 :
    cover property (@(posedge clk) rec_out && rec.has_data && rec.global_iters == 4'd1);
    global_iters_2 :
    cover property (@(posedge clk) rec_out && rec.has_data && rec.global_iters == 4'd2);
    global_iters_3 :
    cover property (@(posedge clk) rec_out && rec.has_data && rec.global_iters == 4'd3);
    global_iters_4 :
    cover property (@(posedge clk) rec_out && rec.has_data && rec.global_iters == 4'd4);
    global_iters_5 :
    cover property (@(posedge clk) rec_out && rec.has_data && rec.global_iters == 4'd5);
    global_iters_6 :
    cover property (@(posedge clk) rec_out && rec.has_data && rec.global_iters == 4'd6);
  end

endmodule

bind dsg_sbuf dsg_cover_sbuf #(
    .CFG(CFG)
) u_cover_sbuf (
    .clk      (clk),
    .rst_n    (rst_n),
    .det_req  (det_req),
    .det_rsp  (det_rsp),
    .dec_req  (dec_req),
    .dec_rsp  (dec_rsp),
    .rec_valid(rec_valid),
    .rec      (rec),
    .rec_take (rec_take)
);
