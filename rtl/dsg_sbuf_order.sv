// Buffer grant order and reclaim victim

module dsg_sbuf_order
  import dsg_pkg::*;
#(
    parameter int unsigned SLOTS = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [     SLOTS-1:0][SEQ_W-1:0] slot_seq,
    input  logic [     SLOTS-1:0]            free_mask,
    input  logic [     SLOTS-1:0]            victim_mask,
    input  logic [     SLOTS-1:0]            det_ready,
    input  logic [     SLOTS-1:0]            dec_ready,
    input  logic [     SLOTS-1:0]            det_first,
    input  logic [     SLOTS-1:0]            dec_first,
    input  logic [     SLOTS-1:0]            first_wait,
    input  logic                             first_pending,
    input  logic                             det_idle,
    input  logic                             dec_idle,
    input  logic                             det_done,
    input  logic                             alloc_now,
    output logic [SLOT_IDX_W-1:0]            free_slot,
    output logic [SLOT_IDX_W-1:0]            victim,
    output logic                             victim_any,
    output logic [SLOT_IDX_W-1:0]            victim_next,
    output logic                             det_grant,
    output logic [SLOT_IDX_W-1:0]            det_grant_slot,
    output logic                             dec_grant,
    output logic [SLOT_IDX_W-1:0]            dec_grant_slot
);

  localparam bit HOLD_LATER = SLOTS < 4;

  logic             det_ended;
  logic             hold_later;
  logic [SLOTS-1:0] free_pick;
  logic [SLOTS-1:0] victim_pick;
  logic [SLOTS-1:0] det_choice;
  logic [SLOTS-1:0] dec_choice;
  logic [SLOTS-1:0] det_pick;
  logic [SLOTS-1:0] dec_pick;
  logic [SLOTS-1:0] first_oldest;
  logic             first_blocked;

  // Older of two sequence numbers, modulo the counter
  function automatic logic seq_older(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = b - a;
    return !diff[SEQ_W-1] && (diff != '0);
  endfunction

  // Oldest slot of a mask
  function automatic logic [SLOTS-1:0] pick_oldest(input logic [SLOTS-1:0] mask,
                                                   input logic [SLOTS-1:0][SEQ_W-1:0] seqs);
    logic [SLOTS-1:0] pick;
    for (int i = 0; i < SLOTS; i++) begin
      pick[i] = mask[i];
      for (int j = 0; j < SLOTS; j++) begin
        if (j != i && mask[j] && !seq_older(seqs[i], seqs[j])) begin
          pick[i] = 1'b0;
        end
      end
    end
    return pick;
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] slot_index(input logic [SLOTS-1:0] onehot);
    logic [SLOT_IDX_W-1:0] index;
    index = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (onehot[i]) begin
        index = SLOT_IDX_W'(i);
      end
    end
    return index;
  endfunction

  // Lowest free slot and oldest iterating sector
  always_comb begin
    free_pick = '0;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (free_mask[k]) begin
        free_pick = '0;
        free_pick[k] = 1'b1;
      end
    end
  end

  assign free_slot   = slot_index(free_pick);
  assign victim_pick = pick_oldest(victim_mask, slot_seq);
  assign victim_next = slot_index(victim_pick);

  // Choose the victim a clock ahead, so that a reclaim reads its slot from flops.
  // The choice goes stale only when a sector starts or stops iterating. One that stops leaves a
  // free slot, and one that starts is younger than every other, so a reclaim, which needs every
  // slot busy, never takes a stale victim. The assertion victim_current checks this.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim     <= '0;
      victim_any <= 1'b0;
    end else begin
      victim     <= victim_next;
      victim_any <= |victim_mask;
    end
  end

  // With fewer than four slots, a neighbour must free its slot within one sector time of its
  // first pass becoming ready, and a later pass started just before that would prevent it. Hold
  // later passes while a first pass is pending, except in the clock after a pass ends.
  assign hold_later = HOLD_LATER && first_pending && !det_ended;

  // First passes and runs go ahead of later ones, each kind oldest first
  assign det_choice = (|det_first) ? det_first : (hold_later ? '0 : det_ready);
  assign dec_choice = (|dec_first) ? dec_first : dec_ready;
  assign det_pick = pick_oldest(det_choice, slot_seq);
  assign dec_pick = pick_oldest(dec_choice, slot_seq);
  assign det_grant_slot = slot_index(det_pick);
  assign dec_grant_slot = slot_index(dec_pick);

  // Keep first passes in gate order: while the oldest sector that waits for its first pass is not
  // ready, because its slot still drains a cancelled decoder run, grant the detector nothing
  assign first_oldest = pick_oldest(first_wait, slot_seq);
  assign first_blocked = (first_oldest & ~det_ready) != '0;

  // Hold grants in the clock of an allocation, so that a reclaimed slot is never granted
  assign det_grant = (|det_choice) && det_idle && !alloc_now && !first_blocked;
  assign dec_grant = (|dec_choice) && dec_idle && !alloc_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_ended <= 1'b0;
    end else begin
      det_ended <= det_done;
    end
  end

`ifndef SYNTHESIS
  // One sector picked, from the ready ones
  det_pick_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_grant |-> (det_pick != '0) && ((det_pick & (det_pick - SLOTS'(1))) == '0) &&
      ((det_pick & ~det_ready) == '0));

  dec_pick_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_grant |-> (dec_pick != '0) && ((dec_pick & (dec_pick - SLOTS'(1))) == '0) &&
      ((dec_pick & ~dec_ready) == '0));

  // First passes and runs ahead, and no later pass while one is held
  det_first_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_grant && (det_first != '0) |-> (det_pick & det_first) != '0);

  dec_first_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_grant && (dec_first != '0) |-> (dec_pick & dec_first) != '0);

  det_first_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_grant && (det_first != '0) |-> (det_pick & first_oldest) != '0);

  det_later_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_grant && hold_later |-> (det_pick & det_first) != '0);

  // Victim and free slot come from their masks
  victim_from_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    (victim_mask != '0) |-> (victim_pick != '0) && ((victim_pick & ~victim_mask) == '0));

  free_from_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_mask != '0) |-> (free_pick != '0) && ((free_pick & ~free_mask) == '0));
`endif

endmodule
