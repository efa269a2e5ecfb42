// Servo symbols, SAM search and field decode

module dsg_srv_sym
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  dsg_srv_fmt_t                                    fmt,
    input  logic                                            clear,
    input  logic                                            start,
    input  logic         [    CFG.lanes-1:0][    SMP_W-1:0] sample,
    input  logic         [    CFG.lanes-1:0][SRV_POS_W-1:0] pos,
    input  logic                                            gate,
    input  logic         [    SRV_MAG_W-1:0]                amp,
    output logic                                            sam_found,
    output logic                                            sam_missed,
    output logic         [    SRV_BIT_W-1:0]                sam_pos,
    output logic                                            sam_valid,
    output logic         [SRV_TRACK_MAX-1:0]                track,
    output logic                                            track_valid,
    output logic         [SRV_WEDGE_MAX-1:0]                wedge,
    output logic                                            wedge_valid
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned GROUPS = 2;
  localparam int unsigned QUAD = 4;
  localparam int unsigned PARTS = LANES / QUAD;
  localparam int unsigned SYM_LSB = SRV_FRAC_W + 1;
  localparam int unsigned SYM_W = SRV_POS_W - SYM_LSB;
  localparam int unsigned TPL_IDX_W = 5;
  localparam int unsigned TPL_LSB = SYM_LSB - TPL_IDX_W;
  localparam int unsigned PART_W = SRV_SYM_PROD_W + 2;
  localparam int unsigned SAM_CNT_W = 5;
  localparam int unsigned SAM_ERR_PARTS = SRV_SAM_MAX / QUAD;
  localparam int unsigned SAM_ERR_PART_W = 3;
  localparam int unsigned SAM_ERR_W = 5;
  localparam int unsigned FIELD_CNT_W = 6;
  localparam int unsigned PLACE_W = SRV_BIT_W + 1;
  localparam int unsigned PERIODS_W = 3;
  localparam int unsigned FIELD_DELAY = 3;
  localparam int unsigned AMP_PARTS = 3;
  localparam int unsigned AMP_PART_W = SRV_MAG_W / AMP_PARTS;
  localparam int unsigned FRAC_PARTS = 2;
  localparam int unsigned FRAC_PART_W = SRV_WEAK_W / FRAC_PARTS;
  localparam int unsigned WEAK_PROD_W = SRV_MAG_W + SRV_WEAK_W;
  localparam int unsigned THR_W = WEAK_PROD_W - SRV_WEAK_SHIFT;
  localparam int unsigned LEVEL_W = THR_W + 1;

  typedef logic signed [SRV_SYM_PROD_W-1:0] prod_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SRV_SYM_SUM_W-1:0] sum_t;
  typedef logic signed [LEVEL_W-1:0] level_t;

  // Derive the wedge constants from the registered format
  logic [  SAM_CNT_W-1:0] sam_last;
  logic [SRV_SAM_MAX-1:0] sam_mask;
  logic                   align;
  logic [    PLACE_W-1:0] place_lo;
  logic [    PLACE_W-1:0] place_hi;
  logic [            1:0] place_phase;
  logic [FIELD_CNT_W-1:0] track_last;
  logic [FIELD_CNT_W-1:0] field_last;
  logic                   wedge_empty;
  logic [  PERIODS_W-1:0] periods_next;

  assign periods_next = PERIODS_W'((5'(fmt.sam_window) + 5'd2) >> 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sam_last    <= '0;
      sam_mask    <= '0;
      align       <= 1'b0;
      place_lo    <= '0;
      place_hi    <= '0;
      place_phase <= '0;
      track_last  <= '0;
      field_last  <= '0;
      wedge_empty <= 1'b0;
    end else begin
      sam_last <= SAM_CNT_W'(fmt.sam_len) - SAM_CNT_W'(1);
      for (int bit_index = 0; bit_index < SRV_SAM_MAX; bit_index++) begin
        sam_mask[bit_index] <= (bit_index < int'(fmt.sam_len));
      end
      align       <= fmt.pre_len[0];
      place_lo    <= PLACE_W'(fmt.pre_len) - (PLACE_W'(periods_next) << 2);
      place_hi    <= PLACE_W'(fmt.pre_len) + (PLACE_W'(periods_next) << 2);
      place_phase <= fmt.pre_len[1:0];
      track_last  <= FIELD_CNT_W'(fmt.track_bits) - FIELD_CNT_W'(1);
      field_last  <= FIELD_CNT_W'(fmt.track_bits) + FIELD_CNT_W'(fmt.wedge_bits) - FIELD_CNT_W'(1);
      wedge_empty <= (fmt.wedge_bits == '0);
    end
  end

  // Follow the phase and the gate of the delayed stream. The symbol path
  // begins with the start clock, the first whose positions carry the phase,
  // and ends for good at the first low gate bit.
  logic phased;
  logic fallen;
  logic first_in;
  logic live_in;

  assign first_in = start;
  assign live_in  = (start || phased) && gate && !fallen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phased <= 1'b0;
      fallen <= 1'b0;
    end else if (clear) begin
      phased <= 1'b0;
      fallen <= 1'b0;
    end else begin
      if (start) begin
        phased <= 1'b1;
      end
      if ((start || phased) && !gate) begin
        fallen <= 1'b1;
      end
    end
  end

  // Form the weak threshold once a wedge. The amplitude is split in three and
  // the fraction in two, so that each partial product fits one stage.
  logic   [  AMP_PARTS-1:0][           FRAC_PARTS-1:0][AMP_PART_W+FRAC_PART_W-1:0] weak_piece;
  logic   [  AMP_PARTS-1:0][AMP_PART_W+SRV_WEAK_W-1:0]                             weak_part;
  logic   [      THR_W-1:0]                                                        thr;
  level_t                                                                          thr_neg;
  logic   [WEAK_PROD_W-1:0]                                                        weak_prod;

  assign weak_prod = WEAK_PROD_W'(weak_part[0]) + (WEAK_PROD_W'(weak_part[1]) << AMP_PART_W) +
      (WEAK_PROD_W'(weak_part[2]) << (2 * AMP_PART_W));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weak_piece <= '0;
      weak_part  <= '0;
      thr        <= '0;
      thr_neg    <= '0;
    end else begin
      for (int part = 0; part < AMP_PARTS; part++) begin
        if (start) begin
          for (int half = 0; half < FRAC_PARTS; half++) begin
            weak_piece[part][half] <= amp[part*AMP_PART_W+:AMP_PART_W] *
                fmt.weak_frac[half*FRAC_PART_W+:FRAC_PART_W];
          end
        end
        weak_part[part] <= (AMP_PART_W + SRV_WEAK_W)'(weak_piece[part][0]) +
            ((AMP_PART_W + SRV_WEAK_W)'(weak_piece[part][1]) << FRAC_PART_W);
      end
      thr     <= THR_W'(weak_prod >> SRV_WEAK_SHIFT);
      thr_neg <= -$signed({1'b0, thr});
    end
  end

  // Look up the template and flag the lanes of the next symbol. The clear
  // empties the stages ahead of the accumulators, because the delay line
  // still carries the previous wedge when a new gate is taken soon after it.
  logic                                 tpl_live;
  logic                                 tpl_first;
  logic [LANES-1:0][         SMP_W-1:0] tpl_sample;
  logic [LANES-1:0][SRV_TEMPLATE_W-1:0] tpl_entry;
  logic [LANES-1:0]                     tpl_next;
  logic                                 tpl_new;
  logic [SYM_W-1:0]                     tpl_index;
  logic                                 last_parity;
  logic [LANES-1:0][     SRV_POS_W-1:0] rel_pos;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rel_pos[lane] = pos[lane] - (SRV_POS_W'(align) << SRV_FRAC_W);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_live    <= 1'b0;
      tpl_first   <= 1'b0;
      tpl_sample  <= '0;
      tpl_entry   <= '0;
      tpl_next    <= '0;
      tpl_new     <= 1'b0;
      tpl_index   <= '0;
      last_parity <= 1'b0;
    end else begin
      tpl_live   <= live_in && !clear;
      tpl_first  <= first_in;
      tpl_sample <= sample;
      for (int lane = 0; lane < LANES; lane++) begin
        tpl_entry[lane] <= fmt.template_table[rel_pos[lane][TPL_LSB+:TPL_IDX_W]];
        tpl_next[lane]  <= rel_pos[lane][SYM_LSB] != rel_pos[0][SYM_LSB];
      end
      tpl_new     <= rel_pos[0][SYM_LSB] != last_parity;
      tpl_index   <= rel_pos[0][SYM_LSB+:SYM_W];
      last_parity <= rel_pos[LANES-1][SYM_LSB];
    end
  end

  // Multiply by the template
  logic              prod_live;
  logic              prod_first;
  prod_t [LANES-1:0] prod;
  logic  [LANES-1:0] prod_next;
  logic              prod_new;
  logic  [SYM_W-1:0] prod_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_live  <= 1'b0;
      prod_first <= 1'b0;
      prod       <= '0;
      prod_next  <= '0;
      prod_new   <= 1'b0;
      prod_index <= '0;
    end else begin
      prod_live  <= tpl_live && !clear;
      prod_first <= tpl_first;
      prod_next  <= tpl_next;
      prod_new   <= tpl_new;
      prod_index <= tpl_index;
      for (int lane = 0; lane < LANES; lane++) begin
        prod[lane] <= prod_t'($signed(tpl_sample[lane]) * $signed(tpl_entry[lane]));
      end
    end
  end

  // Sum each group of four lanes, lane 0's symbol and the next symbol apart
  logic                          tree_live;
  logic                          tree_first;
  part_t [GROUPS-1:0][PARTS-1:0] tree_part;
  logic                          tree_any_next;
  logic                          tree_new;
  logic  [ SYM_W-1:0]            tree_index;
  part_t [GROUPS-1:0][PARTS-1:0] tree_part_next;

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      for (int group = 0; group < GROUPS; group++) begin
        part_t [QUAD-1:0] masked;
        for (int lane = 0; lane < QUAD; lane++) begin
          masked[lane] = (prod_next[part*QUAD+lane] == (group == 1)) ?
              PART_W'(prod[part*QUAD+lane]) : '0;
        end
        tree_part_next[group][part] = (masked[0] + masked[1]) + (masked[2] + masked[3]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_live     <= 1'b0;
      tree_first    <= 1'b0;
      tree_part     <= '0;
      tree_any_next <= 1'b0;
      tree_new      <= 1'b0;
      tree_index    <= '0;
    end else begin
      tree_live     <= prod_live && !clear;
      tree_first    <= prod_first;
      tree_part     <= tree_part_next;
      tree_new      <= prod_new;
      tree_index    <= prod_index;
      tree_any_next <= |prod_next;
    end
  end

  // Accumulate the open symbol and hand on a completed one. At most one
  // symbol completes a clock, because a clock spans at most 2 servo bits.
  sum_t             group_sum;
  sum_t             next_sum;
  sum_t             acc_sum;
  logic             acc_ok;
  logic             done_valid;
  sum_t             done_sum;
  logic [SYM_W-1:0] done_index;
  logic             done_new;

  always_comb begin
    group_sum = '0;
    next_sum  = '0;
    for (int part = 0; part < PARTS; part++) begin
      group_sum = group_sum + SRV_SYM_SUM_W'(tree_part[0][part]);
      next_sum  = next_sum + SRV_SYM_SUM_W'(tree_part[1][part]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_sum    <= '0;
      acc_ok     <= 1'b0;
      done_valid <= 1'b0;
      done_sum   <= '0;
      done_index <= '0;
      done_new   <= 1'b0;
    end else if (clear) begin
      acc_sum    <= '0;
      acc_ok     <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      done_valid <= 1'b0;
      done_index <= tree_index;
      done_new   <= tree_new;
      if (tree_live && tree_first) begin
        // Drop the symbol that holds lane 0, part of it came before the phase
        acc_sum <= tree_any_next ? next_sum : group_sum;
        acc_ok  <= tree_any_next;
      end else if (tree_live && tree_new) begin
        done_valid <= acc_ok;
        done_sum   <= acc_sum;
        acc_sum    <= group_sum;
        acc_ok     <= 1'b1;
      end else if (tree_live && tree_any_next) begin
        done_valid <= acc_ok;
        done_sum   <= acc_sum + group_sum;
        acc_sum    <= next_sum;
        acc_ok     <= 1'b1;
      end else begin
        acc_sum <= acc_sum + group_sum;
      end
    end
  end

  // Decide the symbol and flag it weak against the threshold
  logic               dec_valid;
  logic               dec_bit;
  logic               dec_weak;
  logic   [SYM_W-1:0] dec_index;
  level_t             done_level;

  assign done_level = LEVEL_W'(done_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
      dec_bit   <= 1'b0;
      dec_weak  <= 1'b0;
      dec_index <= '0;
    end else if (clear) begin
      dec_valid <= 1'b0;
    end else begin
      dec_valid <= done_valid;
      dec_bit   <= (done_sum > 0);
      dec_weak  <= (done_level < $signed({1'b0, thr})) && (done_level > thr_neg);
      dec_index <= done_new ? done_index - SYM_W'(1) : done_index;
    end
  end

  // Compare the last decisions with the SAM pattern, a weak symbol as an error
  logic [  SRV_SAM_MAX-2:0]                     history;
  logic [  SRV_SAM_MAX-2:0]                     weak_history;
  logic [    SAM_CNT_W-1:0]                     decided;
  logic                                         cand_valid;
  logic [    SRV_BIT_W-1:0]                     cand_pos;
  logic [SAM_ERR_PARTS-1:0][SAM_ERR_PART_W-1:0] cand_part;
  logic [  SRV_SAM_MAX-1:0]                     history_next;
  logic [  SRV_SAM_MAX-1:0]                     weak_next;
  logic [  SRV_SAM_MAX-1:0]                     mismatch;

  assign history_next = {history, dec_bit};
  assign weak_next    = {weak_history, dec_weak};
  assign mismatch     = ((history_next ^ fmt.sam) | weak_next) & sam_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history      <= '0;
      weak_history <= '0;
      decided      <= '0;
      cand_valid   <= 1'b0;
      cand_pos     <= '0;
      cand_part    <= '0;
    end else if (clear) begin
      history      <= '0;
      weak_history <= '0;
      decided      <= '0;
      cand_valid   <= 1'b0;
    end else begin
      cand_valid <= dec_valid && (decided >= sam_last);
      cand_pos   <= {dec_index - SYM_W'(sam_last), align};
      for (int part = 0; part < SAM_ERR_PARTS; part++) begin
        cand_part[part] <= SAM_ERR_PART_W'(mismatch[part*QUAD]) +
            SAM_ERR_PART_W'(mismatch[part*QUAD+1]) + SAM_ERR_PART_W'(mismatch[part*QUAD+2]) +
            SAM_ERR_PART_W'(mismatch[part*QUAD+3]);
      end
      if (dec_valid) begin
        history      <= history_next[SRV_SAM_MAX-2:0];
        weak_history <= weak_next[SRV_SAM_MAX-2:0];
        if (decided < SAM_CNT_W'(SRV_SAM_MAX)) begin
          decided <= decided + SAM_CNT_W'(1);
        end
      end
    end
  end

  // Count the errors and check the tolerance and the place
  logic                 hit;
  logic                 last_place;
  logic [SRV_BIT_W-1:0] hit_pos;
  logic [SAM_ERR_W-1:0] errors;
  logic                 at_place;

  assign errors = (SAM_ERR_W'(cand_part[0]) + SAM_ERR_W'(cand_part[1])) +
      (SAM_ERR_W'(cand_part[2]) + SAM_ERR_W'(cand_part[3]));
  assign at_place = (cand_pos[1:0] == place_phase) && (PLACE_W'(cand_pos) >= place_lo) &&
      (PLACE_W'(cand_pos) <= place_hi);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit        <= 1'b0;
      last_place <= 1'b0;
      hit_pos    <= '0;
    end else if (clear) begin
      hit <= 1'b0;
      last_place <= 1'b0;
    end else begin
      hit        <= cand_valid && at_place && (errors <= SAM_ERR_W'(fmt.sam_tol));
      last_place <= cand_valid && (PLACE_W'(cand_pos) >= place_hi);
      hit_pos    <= cand_pos;
    end
  end

  // Take the first hit, or miss once the last place has gone without one
  logic searched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searched   <= 1'b0;
      sam_found  <= 1'b0;
      sam_missed <= 1'b0;
      sam_valid  <= 1'b0;
      sam_pos    <= '0;
    end else if (clear) begin
      searched   <= 1'b0;
      sam_found  <= 1'b0;
      sam_missed <= 1'b0;
      sam_valid  <= 1'b0;
      sam_pos    <= '0;
    end else begin
      sam_found  <= 1'b0;
      sam_missed <= 1'b0;
      if (!searched && hit) begin
        searched  <= 1'b1;
        sam_found <= 1'b1;
        sam_valid <= 1'b1;
        sam_pos   <= hit_pos;
      end else if (!searched && last_place) begin
        searched   <= 1'b1;
        sam_missed <= 1'b1;
      end
    end
  end

  // Delay the decisions until the SAM is known
  logic [FIELD_DELAY-1:0] late_valid;
  logic [FIELD_DELAY-1:0] late_bit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid <= '0;
      late_bit   <= '0;
    end else if (clear) begin
      late_valid <= '0;
    end else begin
      late_valid <= {late_valid[FIELD_DELAY-2:0], dec_valid};
      late_bit   <= {late_bit[FIELD_DELAY-2:0], dec_bit};
    end
  end

  // Decode the track and wedge fields
  logic                   fields_on;
  logic                   fields_done;
  logic [FIELD_CNT_W-1:0] field_count;
  logic                   take;
  logic                   take_bit;

  assign take = fields_on && !fields_done && late_valid[FIELD_DELAY-1];
  assign take_bit = late_bit[FIELD_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_on   <= 1'b0;
      fields_done <= 1'b0;
      field_count <= '0;
      track_valid <= 1'b0;
      track       <= '0;
      wedge_valid <= 1'b0;
      wedge       <= '0;
    end else if (clear) begin
      fields_on   <= 1'b0;
      fields_done <= 1'b0;
      field_count <= '0;
      track_valid <= 1'b0;
      track       <= '0;
      wedge_valid <= 1'b0;
      wedge       <= '0;
    end else begin
      fields_on <= sam_valid;
      if (take) begin
        field_count <= field_count + FIELD_CNT_W'(1);
        if (!track_valid) begin
          track <= {track[SRV_TRACK_MAX-2:0], track[0] ^ take_bit};
          if (field_count == track_last) begin
            track_valid <= 1'b1;
            if (wedge_empty) begin
              wedge_valid <= 1'b1;
              fields_done <= 1'b1;
            end
          end
        end else begin
          wedge <= {wedge[SRV_WEDGE_MAX-2:0], take_bit};
          if (field_count == field_last) begin
            wedge_valid <= 1'b1;
            fields_done <= 1'b1;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Track the SAM decision and the threshold's stages for the checks below
  logic       sam_seen;
  logic [3:0] thr_stage;
  logic       thr_ready;

  assign thr_ready = thr_stage[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sam_seen  <= 1'b0;
      thr_stage <= '0;
    end else if (clear) begin
      sam_seen  <= 1'b0;
      thr_stage <= '0;
    end else begin
      if (sam_found || sam_missed) begin
        sam_seen <= 1'b1;
      end
      thr_stage <= {thr_stage[2:0], start || thr_stage[0]};
    end
  end

  // Tell a place b = P + 4 k with |k| <= K from the format itself
  function automatic logic allowed_place(input logic [SRV_BIT_W-1:0] place,
                                         input logic [8:0] pre_len, input logic [3:0] window);
    int offset;
    int reach;
    offset = int'(place) - int'(pre_len);
    reach  = 4 * ((int'(window) + 2) / 4);
    return ((offset % 4) == 0) && (offset >= -reach) && (offset <= reach);
  endfunction

  a_one_symbol_a_clock :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tree_live && !tree_first) |-> !(tree_new && tree_any_next))
  else $error("two symbols completed in one clock");

  a_one_sam :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sam_found || sam_missed) |-> (!sam_seen && !(sam_found && sam_missed)))
  else $error("more than one SAM decision in a wedge");

  a_sam_at_place :
  assert property (@(posedge clk) disable iff (!rst_n) sam_found |-> allowed_place(
      sam_pos, fmt.pre_len, fmt.sam_window
  ))
  else $error("SAM found at a place the search does not allow");

  a_weak_is_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid |-> ((weak_next & sam_mask & ~mismatch) == '0))
  else $error("weak symbol counted as a match");

  a_threshold_first :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> thr_ready)
  else $error("symbol decided before the weak threshold was formed");

  a_fields_after_sam :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take || track_valid || wedge_valid) |-> sam_valid)
  else $error("field decoded without a SAM");

  a_sam_valid_searched :
  assert property (@(posedge clk) disable iff (!rst_n) sam_valid |-> searched)
  else $error("SAM flag set without a search decision");
`endif

endmodule
