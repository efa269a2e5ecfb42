// Read sequencer cover points

module dsg_cover_acq
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input dsg_set_t                                set,
    input logic                                    read_gate,
    input logic                                    zone_busy,
    input logic                                    eq_valid,
    input logic          [CFG.lanes-1:0][EQ_W-1:0] eq_sample,
    input dsg_loop_ctl_t                           loop_ctl,
    input dsg_cap_req_t                            cap_req,
    input dsg_cap_rsp_t                            cap_rsp
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned MARK_MAX = 32;
  localparam int unsigned DEPTH = LANES + MARK_MAX;
  localparam int unsigned COUNT_W = $clog2(MARK_MAX + 1);

  logic        [  DEPTH-1:0][EQ_W-1:0] history;
  logic        [  DEPTH-1:0][EQ_W-1:0] window;
  logic signed [   EQ_W-1:0]           expected     [MARK_MAX];
  logic        [COUNT_W-1:0]           misses       [   LANES];
  logic        [  LANES-1:0]           hit;
  logic        [COUNT_W-1:0]           first_count;
  logic                                searching;
  logic                                found;
  logic                                at_tolerance;
  logic                                read_gate_q;
  logic                                accepted;
  logic                                closed;

  // Form the SM1 levels through the zone target, two preamble zeros before it
  always_comb begin
    for (int j = 0; j < MARK_MAX; j++) begin
      logic [2:0] bits;
      bits[2] = set.glb.sm1[j];
      bits[1] = (j + 1 < MARK_MAX) ? set.glb.sm1[j+1] : 1'b0;
      bits[0] = (j + 2 < MARK_MAX) ? set.glb.sm1[j+2] : 1'b0;
      if (j + 1 >= int'(set.glb.sm_len)) bits[1] = 1'b0;
      if (j + 2 >= int'(set.glb.sm_len)) bits[0] = 1'b0;
      expected[j] = target_level(set.zone.target_g0, set.zone.target_g1, set.zone.target_g2, bits);
    end
  end

  // Count the SM1 errors outside the margin at each end lane of this clock, newest sample first
  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      window[a] = eq_sample[LANES-1-a];
    end
    for (int a = LANES; a < DEPTH; a++) begin
      window[a] = history[a-LANES];
    end
    for (int o = 0; o < LANES; o++) begin
      misses[o] = '0;
      for (int j = 0; j < MARK_MAX; j++) begin
        int distance;
        distance = int'($signed(window[LANES-1-o+j])) - int'(expected[j]);
        if (j < int'(set.glb.sm_len) && (distance > int'(set.zone.sync_margin)
                                          || -distance > int'(set.zone.sync_margin))) begin
          misses[o] = misses[o] + 1'b1;
        end
      end
      hit[o] = misses[o] <= COUNT_W'(set.zone.sync_tol);
    end
    first_count = '0;
    for (int o = LANES - 1; o >= 0; o--) begin
      if (hit[o]) first_count = misses[o];
    end
  end

  assign searching = loop_ctl.gate && loop_ctl.locked && !loop_ctl.data_field;

  // Keep the sample history and the count of the first SM1 hit of a sector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history      <= '0;
      found        <= 1'b0;
      at_tolerance <= 1'b0;
      read_gate_q  <= 1'b0;
      accepted     <= 1'b0;
    end else begin
      read_gate_q <= read_gate;
      if (cap_rsp.accept) begin
        accepted <= 1'b1;
      end else if (cap_req.close || (cap_req.beat && cap_req.last)) begin
        accepted <= 1'b0;
      end
      if (eq_valid) begin
        history <= window[DEPTH-1:0];
      end
      if (!loop_ctl.gate) begin
        found        <= 1'b0;
        at_tolerance <= 1'b0;
      end else if (searching && eq_valid && !found && |hit) begin
        found        <= 1'b1;
        at_tolerance <= first_count == COUNT_W'(set.zone.sync_tol);
      end
    end
  end

  // Records that the sequencer ends with a close, before any beat
  assign closed = rst_n && accepted && cap_req.close;

  record_end_no_tone :
  cover property (@(posedge clk) closed && cap_req.reason == END_NO_TONE);
  record_end_sync_timeout :
  cover property (@(posedge clk) closed && cap_req.reason == END_SYNC_TIMEOUT);
  record_end_gate_drop :
  cover property (@(posedge clk) closed && cap_req.reason == END_GATE_DROP);
  record_end_no_zone :
  cover property (@(posedge clk) closed && cap_req.reason == END_NO_ZONE);
  record_end_both_gates :
  cover property (@(posedge clk) closed && cap_req.reason == END_ABORTED);

  // Sync outcomes
  sync_sm1_found :
  cover property (@(posedge clk) rst_n && cap_req.beat && cap_req.first && !cap_req.sm2_framed);
  sync_sm2_found :
  cover property (@(posedge clk) rst_n && cap_req.beat && cap_req.first && cap_req.sm2_framed);
  sync_timeout :
  cover property (@(posedge clk) rst_n && cap_req.close && cap_req.reason == END_SYNC_TIMEOUT);
  sync_sm1_at_tolerance :
  cover property (@(posedge clk) rst_n && cap_req.beat && cap_req.first && !cap_req.sm2_framed &&
                  at_tolerance && set.zone.sync_tol != '0);

  // Read gate refused while a commit is pending
  read_gate_busy :
  cover property (@(posedge clk) rst_n && read_gate && !read_gate_q && zone_busy);

endmodule

bind dsg_acq dsg_cover_acq #(
    .CFG(CFG)
) u_cover_acq (
    .clk      (clk),
    .rst_n    (rst_n),
    .set      (set),
    .read_gate(read_gate),
    .zone_busy(zone_busy),
    .eq_valid (eq_valid),
    .eq_sample(eq_sample),
    .loop_ctl (loop_ctl),
    .cap_req  (cap_req),
    .cap_rsp  (cap_rsp)
);
