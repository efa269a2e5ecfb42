// Miter of the servo symbol stage and its mutant

module srv_sym_miter
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
(
    input logic                                              clk,
    input dsg_srv_fmt_t                                      fmt,
    input logic                                              clear,
    input logic                                              start,
    input logic         [DSG_SMALL.lanes-1:0][    SMP_W-1:0] sample,
    input logic         [DSG_SMALL.lanes-1:0][SRV_POS_W-1:0] pos,
    input logic                                              gate,
    input logic         [      SRV_MAG_W-1:0]                amp
);

  // Reset in the first clock only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Track the gate rule of the servo unit
  logic opened;
  logic seen;
  logic low;

  always_ff @(posedge clk) begin
    if (!started) begin
      opened <= 1'b0;
      seen   <= 1'b0;
      low    <= 1'b0;
    end else if (clear) begin
      opened <= 1'b1;
      seen   <= 1'b0;
      low    <= 1'b0;
    end else begin
      if (start) begin
        seen <= 1'b1;
      end
      if ((start || seen) && !gate) begin
        low <= 1'b1;
      end
    end
  end

  // Keep the delayed gate low from a reset to the first clear, and from its
  // fall in the symbol path to the next clear
  always_comb begin
    if (started && !clear && (!opened || low)) begin
      assume (!gate);
    end
  end

  // Both copies
  logic                     gold_sam_found;
  logic                     gold_sam_missed;
  logic [    SRV_BIT_W-1:0] gold_sam_pos;
  logic                     gold_sam_valid;
  logic [SRV_TRACK_MAX-1:0] gold_track;
  logic                     gold_track_valid;
  logic [SRV_WEDGE_MAX-1:0] gold_wedge;
  logic                     gold_wedge_valid;
  logic                     gate_sam_found;
  logic                     gate_sam_missed;
  logic [    SRV_BIT_W-1:0] gate_sam_pos;
  logic                     gate_sam_valid;
  logic [SRV_TRACK_MAX-1:0] gate_track;
  logic                     gate_track_valid;
  logic [SRV_WEDGE_MAX-1:0] gate_wedge;
  logic                     gate_wedge_valid;

  dsg_srv_sym #(
      .CFG(DSG_SMALL)
  ) gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .fmt        (fmt),
      .clear      (clear),
      .start      (start),
      .sample     (sample),
      .pos        (pos),
      .gate       (gate),
      .amp        (amp),
      .sam_found  (gold_sam_found),
      .sam_missed (gold_sam_missed),
      .sam_pos    (gold_sam_pos),
      .sam_valid  (gold_sam_valid),
      .track      (gold_track),
      .track_valid(gold_track_valid),
      .wedge      (gold_wedge),
      .wedge_valid(gold_wedge_valid)
  );

  dsg_srv_sym_mutant #(
      .CFG(DSG_SMALL)
  ) mutant (
      .clk        (clk),
      .rst_n      (rst_n),
      .fmt        (fmt),
      .clear      (clear),
      .start      (start),
      .sample     (sample),
      .pos        (pos),
      .gate       (gate),
      .amp        (amp),
      .sam_found  (gate_sam_found),
      .sam_missed (gate_sam_missed),
      .sam_pos    (gate_sam_pos),
      .sam_valid  (gate_sam_valid),
      .track      (gate_track),
      .track_valid(gate_track_valid),
      .wedge      (gate_wedge),
      .wedge_valid(gate_wedge_valid)
  );

  // Compare every output
  always_comb begin
    if (started) begin
      assert (gold_sam_found == gate_sam_found);
      assert (gold_sam_missed == gate_sam_missed);
      assert (gold_sam_pos == gate_sam_pos);
      assert (gold_sam_valid == gate_sam_valid);
      assert (gold_track == gate_track);
      assert (gold_track_valid == gate_track_valid);
      assert (gold_wedge == gate_wedge);
      assert (gold_wedge_valid == gate_wedge_valid);
    end
  end

  // Strengthen the induction with the registers of both copies. The mutants
  // of this stage change only phased and fallen, which may differ from a reset
  // to the first clear, and after it the mutant's fallen may only lag.
  always_comb begin
    if (started) begin
      assert (gold.phased == seen);
      assert (gold.fallen == low);
      assert (!opened || (mutant.phased == seen));
      assert (!opened || !mutant.fallen || low);
      assert (gold.acc_ok == mutant.acc_ok);
      assert (gold.acc_sum == mutant.acc_sum);
      assert (gold.align == mutant.align);
      assert (gold.cand_part == mutant.cand_part);
      assert (gold.cand_pos == mutant.cand_pos);
      assert (gold.cand_valid == mutant.cand_valid);
      assert (gold.dec_bit == mutant.dec_bit);
      assert (gold.dec_index == mutant.dec_index);
      assert (gold.dec_valid == mutant.dec_valid);
      assert (gold.dec_weak == mutant.dec_weak);
      assert (gold.decided == mutant.decided);
      assert (gold.done_index == mutant.done_index);
      assert (gold.done_new == mutant.done_new);
      assert (gold.done_sum == mutant.done_sum);
      assert (gold.done_valid == mutant.done_valid);
      assert (gold.field_count == mutant.field_count);
      assert (gold.field_last == mutant.field_last);
      assert (gold.fields_done == mutant.fields_done);
      assert (gold.fields_on == mutant.fields_on);
      assert (gold.history == mutant.history);
      assert (gold.hit == mutant.hit);
      assert (gold.hit_pos == mutant.hit_pos);
      assert (gold.last_parity == mutant.last_parity);
      assert (gold.last_place == mutant.last_place);
      assert (gold.late_bit == mutant.late_bit);
      assert (gold.late_valid == mutant.late_valid);
      assert (gold.place_hi == mutant.place_hi);
      assert (gold.place_lo == mutant.place_lo);
      assert (gold.place_phase == mutant.place_phase);
      assert (gold.prod == mutant.prod);
      assert (gold.prod_first == mutant.prod_first);
      assert (gold.prod_index == mutant.prod_index);
      assert (gold.prod_live == mutant.prod_live);
      assert (gold.prod_new == mutant.prod_new);
      assert (gold.prod_next == mutant.prod_next);
      assert (gold.sam_found == mutant.sam_found);
      assert (gold.sam_last == mutant.sam_last);
      assert (gold.sam_mask == mutant.sam_mask);
      assert (gold.sam_missed == mutant.sam_missed);
      assert (gold.sam_pos == mutant.sam_pos);
      assert (gold.sam_valid == mutant.sam_valid);
      assert (gold.searched == mutant.searched);
      assert (gold.thr == mutant.thr);
      assert (gold.thr_neg == mutant.thr_neg);
      assert (gold.tpl_entry == mutant.tpl_entry);
      assert (gold.tpl_first == mutant.tpl_first);
      assert (gold.tpl_index == mutant.tpl_index);
      assert (gold.tpl_live == mutant.tpl_live);
      assert (gold.tpl_new == mutant.tpl_new);
      assert (gold.tpl_next == mutant.tpl_next);
      assert (gold.tpl_sample == mutant.tpl_sample);
      assert (gold.track == mutant.track);
      assert (gold.track_last == mutant.track_last);
      assert (gold.track_valid == mutant.track_valid);
      assert (gold.tree_any_next == mutant.tree_any_next);
      assert (gold.tree_first == mutant.tree_first);
      assert (gold.tree_index == mutant.tree_index);
      assert (gold.tree_live == mutant.tree_live);
      assert (gold.tree_new == mutant.tree_new);
      assert (gold.tree_part == mutant.tree_part);
      assert (gold.weak_history == mutant.weak_history);
      assert (gold.weak_part == mutant.weak_part);
      assert (gold.weak_piece == mutant.weak_piece);
      assert (gold.wedge == mutant.wedge);
      assert (gold.wedge_empty == mutant.wedge_empty);
      assert (gold.wedge_valid == mutant.wedge_valid);
    end
  end

endmodule
