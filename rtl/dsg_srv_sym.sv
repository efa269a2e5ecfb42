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
  localparam int unsigned ALIGNS = 2;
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
  localparam int unsigned WINDOW_W = SRV_BIT_W + 1;
  localparam int unsigned FIELD_DELAY = 3;

  typedef logic signed [SRV_SYM_PROD_W-1:0] prod_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SRV_SYM_SUM_W-1:0] sum_t;

  // Derive the wedge constants from the registered format
  logic [  SAM_CNT_W-1:0] sam_last;
  logic [SRV_SAM_MAX-1:0] sam_mask;
  logic [   WINDOW_W-1:0] window_lo;
  logic [   WINDOW_W-1:0] window_hi;
  logic [FIELD_CNT_W-1:0] track_last;
  logic [FIELD_CNT_W-1:0] field_last;
  logic                   wedge_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sam_last  <= '0;
      sam_mask    <= '0;
      window_lo   <= '0;
      window_hi   <= '0;
      track_last  <= '0;
      field_last  <= '0;
      wedge_empty <= 1'b0;
    end else begin
      sam_last <= SAM_CNT_W'(fmt.sam_len) - SAM_CNT_W'(1);
      for (int bit_index = 0; bit_index < SRV_SAM_MAX; bit_index++) begin
        sam_mask[bit_index] <= (bit_index < int'(fmt.sam_len));
      end
      window_lo   <= WINDOW_W'(fmt.pre_len) - WINDOW_W'(fmt.sam_window);
      window_hi   <= WINDOW_W'(fmt.pre_len) + WINDOW_W'(fmt.sam_window);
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

  // Look up the template and flag the lanes of the next symbol. The clear
  // empties the stages ahead of the accumulators, because the delay line
  // still carries the previous wedge when a new gate is taken soon after it.
  logic                                             tpl_live;
  logic                                             tpl_first;
  logic [ LANES-1:0][SMP_W-1:0]                     tpl_sample;
  logic [ALIGNS-1:0][LANES-1:0][SRV_TEMPLATE_W-1:0] tpl_entry;
  logic [ALIGNS-1:0][LANES-1:0]                     tpl_next;
  logic [ALIGNS-1:0]                                tpl_new;
  logic [ALIGNS-1:0][SYM_W-1:0]                     tpl_index;
  logic [ALIGNS-1:0]                                last_parity;
  logic [ALIGNS-1:0][LANES-1:0][     SRV_POS_W-1:0] rel_pos;

  always_comb begin
    for (int align = 0; align < ALIGNS; align++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        rel_pos[align][lane] = pos[lane] - (SRV_POS_W'(align) << SRV_FRAC_W);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_live    <= 1'b0;
      tpl_first   <= 1'b0;
      tpl_sample  <= '0;
      tpl_entry   <= '0;
      tpl_next    <= '0;
      tpl_new     <= '0;
      tpl_index   <= '0;
      last_parity <= '0;
    end else begin
      tpl_live   <= live_in && !clear;
      tpl_first  <= first_in;
      tpl_sample <= sample;
      for (int align = 0; align < ALIGNS; align++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          tpl_entry[align][lane] <= fmt.template_table[rel_pos[align][lane][TPL_LSB+:TPL_IDX_W]];
          tpl_next[align][lane]  <= rel_pos[align][lane][SYM_LSB] != rel_pos[align][0][SYM_LSB];
        end
        tpl_new[align]     <= rel_pos[align][0][SYM_LSB] != last_parity[align];
        tpl_index[align]   <= rel_pos[align][0][SYM_LSB+:SYM_W];
        last_parity[align] <= rel_pos[align][LANES-1][SYM_LSB];
      end
    end
  end

  // Multiply by the template
  logic                          prod_live;
  logic                          prod_first;
  prod_t [ALIGNS-1:0][LANES-1:0] prod;
  logic  [ALIGNS-1:0][LANES-1:0] prod_next;
  logic  [ALIGNS-1:0]            prod_new;
  logic  [ALIGNS-1:0][SYM_W-1:0] prod_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_live  <= 1'b0;
      prod_first <= 1'b0;
      prod       <= '0;
      prod_next  <= '0;
      prod_new   <= '0;
      prod_index <= '0;
    end else begin
      prod_live  <= tpl_live && !clear;
      prod_first <= tpl_first;
      prod_next  <= tpl_next;
      prod_new   <= tpl_new;
      prod_index <= tpl_index;
      for (int align = 0; align < ALIGNS; align++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          prod[align][lane] <= prod_t'($signed(tpl_sample[lane]) * $signed(tpl_entry[align][lane]));
        end
      end
    end
  end

  // Sum each group of four lanes, lane 0's symbol and the next symbol apart
  logic                                      tree_live;
  logic                                      tree_first;
  part_t [ALIGNS-1:0][GROUPS-1:0][PARTS-1:0] tree_part;
  logic  [ALIGNS-1:0]                        tree_any_next;
  logic  [ALIGNS-1:0]                        tree_new;
  logic  [ALIGNS-1:0][ SYM_W-1:0]            tree_index;
  part_t [ALIGNS-1:0][GROUPS-1:0][PARTS-1:0] tree_part_next;

  always_comb begin
    for (int align = 0; align < ALIGNS; align++) begin
      for (int part = 0; part < PARTS; part++) begin
        for (int group = 0; group < GROUPS; group++) begin
          part_t [QUAD-1:0] masked;
          for (int lane = 0; lane < QUAD; lane++) begin
            masked[lane] = (prod_next[align][part*QUAD+lane] == (group == 1)) ?
                PART_W'(prod[align][part*QUAD+lane]) : '0;
          end
          tree_part_next[align][group][part] = (masked[0] + masked[1]) + (masked[2] + masked[3]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_live     <= 1'b0;
      tree_first    <= 1'b0;
      tree_part     <= '0;
      tree_any_next <= '0;
      tree_new      <= '0;
      tree_index    <= '0;
    end else begin
      tree_live  <= prod_live && !clear;
      tree_first <= prod_first;
      tree_part  <= tree_part_next;
      tree_new   <= prod_new;
      tree_index <= prod_index;
      for (int align = 0; align < ALIGNS; align++) begin
        tree_any_next[align] <= |prod_next[align];
      end
    end
  end

  // Accumulate the open symbol and hand on a completed one. At most one
  // symbol completes a clock, because a clock spans at most 2 servo bits.
  sum_t [ALIGNS-1:0]            group_sum;
  sum_t [ALIGNS-1:0]            next_sum;
  sum_t [ALIGNS-1:0]            acc_sum;
  logic [ALIGNS-1:0]            acc_ok;
  logic [ALIGNS-1:0]            done_valid;
  sum_t [ALIGNS-1:0]            done_sum;
  logic [ALIGNS-1:0][SYM_W-1:0] done_index;
  logic [ALIGNS-1:0]            done_new;

  always_comb begin
    for (int align = 0; align < ALIGNS; align++) begin
      group_sum[align] = '0;
      next_sum[align]  = '0;
      for (int part = 0; part < PARTS; part++) begin
        group_sum[align] = group_sum[align] + SRV_SYM_SUM_W'(tree_part[align][0][part]);
        next_sum[align]  = next_sum[align] + SRV_SYM_SUM_W'(tree_part[align][1][part]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_sum    <= '0;
      acc_ok     <= '0;
      done_valid <= '0;
      done_sum   <= '0;
      done_index <= '0;
      done_new   <= '0;
    end else if (clear) begin
      acc_sum    <= '0;
      acc_ok     <= '0;
      done_valid <= '0;
    end else begin
      for (int align = 0; align < ALIGNS; align++) begin
        done_valid[align] <= 1'b0;
        done_index[align] <= tree_index[align];
        done_new[align]   <= tree_new[align];
        if (tree_live && tree_first) begin
          // Drop the symbol that holds lane 0, part of it came before the phase
          acc_sum[align] <= tree_any_next[align] ? next_sum[align] : group_sum[align];
          acc_ok[align]  <= tree_any_next[align];
        end else if (tree_live && tree_new[align]) begin
          done_valid[align] <= acc_ok[align];
          done_sum[align]   <= acc_sum[align];
          acc_sum[align]    <= group_sum[align];
          acc_ok[align]     <= 1'b1;
        end else if (tree_live && tree_any_next[align]) begin
          done_valid[align] <= acc_ok[align];
          done_sum[align]   <= acc_sum[align] + group_sum[align];
          acc_sum[align]    <= next_sum[align];
          acc_ok[align]     <= 1'b1;
        end else begin
          acc_sum[align] <= acc_sum[align] + group_sum[align];
        end
      end
    end
  end

  // Decide the symbol
  logic [ALIGNS-1:0]            dec_valid;
  logic [ALIGNS-1:0]            dec_bit;
  logic [ALIGNS-1:0][SYM_W-1:0] dec_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid <= '0;
      dec_bit   <= '0;
      dec_index <= '0;
    end else if (clear) begin
      dec_valid <= '0;
    end else begin
      dec_valid <= done_valid;
      for (int align = 0; align < ALIGNS; align++) begin
        dec_bit[align]   <= (done_sum[align] > 0);
        dec_index[align] <= done_new[align] ? done_index[align] - SYM_W'(1) : done_index[align];
      end
    end
  end

  // Compare the last decisions with the SAM pattern
  logic [ALIGNS-1:0][  SRV_SAM_MAX-1:0]                     history;
  logic [ALIGNS-1:0][    SAM_CNT_W-1:0]                     decided;
  logic [ALIGNS-1:0]                                        cand_valid;
  logic [ALIGNS-1:0][    SRV_BIT_W-1:0]                     cand_pos;
  logic [ALIGNS-1:0][SAM_ERR_PARTS-1:0][SAM_ERR_PART_W-1:0] cand_part;
  logic [ALIGNS-1:0][  SRV_SAM_MAX-1:0]                     history_next;
  logic [ALIGNS-1:0][  SRV_SAM_MAX-1:0]                     mismatch;

  always_comb begin
    for (int align = 0; align < ALIGNS; align++) begin
      history_next[align] = {history[align][SRV_SAM_MAX-2:0], dec_bit[align]};
      mismatch[align]     = (history_next[align] ^ fmt.sam) & sam_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history    <= '0;
      decided    <= '0;
      cand_valid <= '0;
      cand_pos   <= '0;
      cand_part  <= '0;
    end else if (clear) begin
      history    <= '0;
      decided    <= '0;
      cand_valid <= '0;
    end else begin
      for (int align = 0; align < ALIGNS; align++) begin
        cand_valid[align] <= dec_valid[align] && (decided[align] >= sam_last);
        cand_pos[align]   <= {dec_index[align] - SYM_W'(sam_last), 1'(align)};
        for (int part = 0; part < SAM_ERR_PARTS; part++) begin
          cand_part[align][part] <= SAM_ERR_PART_W'(mismatch[align][part*QUAD]) +
              SAM_ERR_PART_W'(mismatch[align][part*QUAD+1]) + SAM_ERR_PART_W'(mismatch[align][part*QUAD+2]) +
              SAM_ERR_PART_W'(mismatch[align][part*QUAD+3]);
        end
        if (dec_valid[align]) begin
          history[align] <= history_next[align];
          if (decided[align] < SAM_CNT_W'(SRV_SAM_MAX)) begin
            decided[align] <= decided[align] + SAM_CNT_W'(1);
          end
        end
      end
    end
  end

  // Count the errors and check the tolerance and the window
  logic [ALIGNS-1:0]                hit;
  logic [ALIGNS-1:0]                late;
  logic [ALIGNS-1:0][SAM_ERR_W-1:0] hit_errors;
  logic [ALIGNS-1:0][SRV_BIT_W-1:0] hit_pos;
  logic [ALIGNS-1:0][SAM_ERR_W-1:0] errors;

  always_comb begin
    for (int align = 0; align < ALIGNS; align++) begin
      errors[align] = (SAM_ERR_W'(cand_part[align][0]) + SAM_ERR_W'(cand_part[align][1])) +
          (SAM_ERR_W'(cand_part[align][2]) + SAM_ERR_W'(cand_part[align][3]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit        <= '0;
      late       <= '0;
      hit_errors <= '0;
      hit_pos    <= '0;
    end else if (clear) begin
      hit  <= '0;
      late <= '0;
    end else begin
      for (int align = 0; align < ALIGNS; align++) begin
        hit[align] <= cand_valid[align] && (WINDOW_W'(cand_pos[align]) >= window_lo) &&
            (WINDOW_W'(cand_pos[align]) <= window_hi) && (errors[align] <= SAM_ERR_W'(fmt.sam_tol));
        late[align] <= cand_valid[align] && (WINDOW_W'(cand_pos[align]) > window_hi);
        hit_errors[align] <= errors[align];
        hit_pos[align] <= cand_pos[align];
      end
    end
  end

  // Take the first hit, or miss once a candidate lies past the window
  logic searched;
  logic sam_align;
  logic pick_second;

  assign pick_second = !hit[0] || (hit[1] && ((hit_errors[1] < hit_errors[0]) ||
      ((hit_errors[1] == hit_errors[0]) && (hit_pos[1] < hit_pos[0]))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searched   <= 1'b0;
      sam_found  <= 1'b0;
      sam_missed <= 1'b0;
      sam_valid  <= 1'b0;
      sam_pos    <= '0;
      sam_align  <= 1'b0;
    end else if (clear) begin
      searched   <= 1'b0;
      sam_found  <= 1'b0;
      sam_missed <= 1'b0;
      sam_valid  <= 1'b0;
      sam_pos    <= '0;
      sam_align  <= 1'b0;
    end else begin
      sam_found  <= 1'b0;
      sam_missed <= 1'b0;
      if (!searched && (|hit)) begin
        searched  <= 1'b1;
        sam_found <= 1'b1;
        sam_valid <= 1'b1;
        sam_align <= pick_second;
        sam_pos   <= pick_second ? hit_pos[1] : hit_pos[0];
      end else if (!searched && (|late)) begin
        searched   <= 1'b1;
        sam_missed <= 1'b1;
      end
    end
  end

  // Delay the decisions until the SAM is known
  logic [FIELD_DELAY-1:0][ALIGNS-1:0] late_valid;
  logic [FIELD_DELAY-1:0][ALIGNS-1:0] late_bit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid <= '0;
      late_bit   <= '0;
    end else if (clear) begin
      late_valid <= '0;
    end else begin
      late_valid[0] <= dec_valid;
      late_bit[0]   <= dec_bit;
      for (int stage = 1; stage < FIELD_DELAY; stage++) begin
        late_valid[stage] <= late_valid[stage-1];
        late_bit[stage]   <= late_bit[stage-1];
      end
    end
  end

  // Decode the track and wedge fields of the found alignment
  logic                   fields_on;
  logic                   fields_done;
  logic [FIELD_CNT_W-1:0] field_count;
  logic                   take;
  logic                   take_bit;

  assign take = fields_on && !fields_done && late_valid[FIELD_DELAY-1][sam_align];
  assign take_bit = late_bit[FIELD_DELAY-1][sam_align];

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
  // Track the SAM decisions for the checks below
  logic sam_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sam_seen <= 1'b0;
    end else if (clear) begin
      sam_seen <= 1'b0;
    end else if (sam_found || sam_missed) begin
      sam_seen <= 1'b1;
    end
  end

  a_one_symbol_a_clock :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tree_live && !tree_first) |-> ((tree_new & tree_any_next) == '0))
  else $error("two symbols completed in one clock at one alignment");

  a_one_sam :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sam_found || sam_missed) |-> (!sam_seen && !(sam_found && sam_missed)))
  else $error("more than one SAM decision in a wedge");

  a_sam_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    sam_found |-> ((WINDOW_W'(sam_pos) >= window_lo) && (WINDOW_W'(sam_pos) <= window_hi)))
  else $error("SAM found outside its window");

  a_fields_after_sam :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take || track_valid || wedge_valid) |-> sam_valid)
  else $error("field decoded without a SAM");

  a_sam_valid_searched :
  assert property (@(posedge clk) disable iff (!rst_n) sam_valid |-> searched)
  else $error("SAM flag set without a search decision");
`endif

endmodule
