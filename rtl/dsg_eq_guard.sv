// Runaway and tone guards of the equalizer

module dsg_eq_guard
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  dsg_set_t                                 set,
    input  logic                                     set_load,
    input  dsg_loop_ctl_t                            loop_ctl,
    input  logic                                     eq_valid,
    input  logic          [CFG.lanes-1:0][ EQ_W-1:0] eq_level,
    input  logic          [CFG.lanes-1:0][ERR_W-1:0] eq_err,
    input  logic          [CFG.lanes-1:0]            eq_erasure,
    output logic                                     runaway,
    output logic                                     tone
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned COUNT_W = 10;
  localparam int unsigned WINDOW_W = 6;
  localparam int unsigned TONE_PERIOD = 8;

  // Count large errors in the data field
  logic [          LANES-1:0] over_1;
  logic                       over_field_1;
  logic                       over_valid_1;
  logic [$clog2(LANES+1)-1:0] over_count_2;
  logic                       over_field_2;
  logic                       over_valid_2;
  logic [       WINDOW_W-1:0] err_window;
  logic [        COUNT_W-1:0] err_count;
  logic [        COUNT_W-1:0] err_count_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_1       <= '0;
      over_field_1 <= 1'b0;
      over_valid_1 <= 1'b0;
    end else begin
      over_field_1 <= loop_ctl.data_field;
      over_valid_1 <= eq_valid;
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [ERR_W+1:0] err;
        logic signed [ERR_W+1:0] limit;
        err   = (ERR_W + 2)'($signed(eq_err[lane]));
        limit = $signed({2'b00, set.zone.eq_err_thresh});
        over_1[lane] <= eq_valid && loop_ctl.data_field && !eq_erasure[lane] &&
            ((err > limit) || (-err > limit));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_count_2 <= '0;
      over_field_2 <= 1'b0;
      over_valid_2 <= 1'b0;
    end else begin
      logic [$clog2(LANES+1)-1:0] count;
      count = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        count = count + $bits(count)'(over_1[lane]);
      end
      over_count_2 <= count;
      over_field_2 <= over_field_1;
      over_valid_2 <= over_valid_1;
    end
  end

  assign err_count_next = ((err_window == '0) ? '0 : err_count) + COUNT_W'(over_count_2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_window <= '0;
      err_count  <= '0;
      runaway    <= 1'b0;
    end else begin
      if (!over_field_2) begin
        err_window <= '0;
        err_count  <= '0;
      end else if (over_valid_2) begin
        err_window <= err_window + WINDOW_W'(1);
        err_count  <= err_count_next;
      end
      if (set_load || !loop_ctl.gate) begin
        runaway <= 1'b0;
      end else if (over_field_2 && over_valid_2 &&
                   (err_count_next > COUNT_W'(set.zone.eq_err_limit))) begin
        runaway <= 1'b1;
      end
    end
  end

  // Watch for periodic decisions
  localparam int unsigned GROUPS = (LANES + 3) / 4;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned MISS_N_W = $clog2(LANES + 1);
  localparam int unsigned LANES_LOG = $clog2(LANES);
  localparam int unsigned POS_W = 8;
  localparam int unsigned MISS_W = POS_W + LANES_LOG;
  localparam int unsigned FRAC_LOG = 6;
  localparam int unsigned LIM_SUM_W = 7;
  localparam int unsigned HOLD_LIM_W = 6 + POS_W;
  localparam int unsigned REL_LIM_W = LIM_SUM_W + POS_W;
  localparam int unsigned CMP_W = REL_LIM_W + LANES_LOG + 1;

  // Register the window limits
  logic [ LIM_SUM_W-1:0] lim_sum_q;
  logic [HOLD_LIM_W-1:0] hold_lim_q;
  logic [ REL_LIM_W-1:0] rel_lim_q;
  logic [     POS_W-1:0] win_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lim_sum_q  <= '0;
      hold_lim_q <= '0;
      rel_lim_q  <= '0;
      win_last_q <= '0;
    end else begin
      lim_sum_q  <= LIM_SUM_W'(set.zone.tone_miss) + LIM_SUM_W'(set.zone.tone_hyst);
      hold_lim_q <= HOLD_LIM_W'(set.zone.tone_miss) * HOLD_LIM_W'(set.zone.tone_window);
      rel_lim_q  <= REL_LIM_W'(lim_sum_q) * REL_LIM_W'(set.zone.tone_window);
      win_last_q <= set.zone.tone_window - POS_W'(1);
    end
  end

  // Compare each lane with the level a tone period earlier
  logic [      TONE_PERIOD-1:0][EQ_W-1:0] level_history;
  logic [TONE_PERIOD+LANES-1:0][EQ_W-1:0] level_line;
  logic [            LANES-1:0]           miss_1;
  logic                                   tone_field_1;
  logic                                   tone_valid_1;

  always_comb begin
    for (int j = 0; j < TONE_PERIOD; j++) begin
      level_line[j] = level_history[j];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      level_line[TONE_PERIOD+lane] = eq_level[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_history <= '0;
      miss_1        <= '0;
      tone_field_1  <= 1'b0;
      tone_valid_1  <= 1'b0;
    end else begin
      if (eq_valid) begin
        for (int j = 0; j < TONE_PERIOD; j++) begin
          level_history[j] <= level_line[LANES+j];
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        miss_1[lane] <= eq_valid && (eq_level[lane] != level_line[lane]);
      end
      tone_field_1 <= loop_ctl.data_field;
      tone_valid_1 <= eq_valid;
    end
  end

  // Count misses per group of four lanes
  logic [GROUPS-1:0][GROUP_W-1:0] group_2;
  logic                           tone_field_2;
  logic                           tone_valid_2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_2      <= '0;
      tone_field_2 <= 1'b0;
      tone_valid_2 <= 1'b0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        logic [GROUP_W-1:0] count;
        count = '0;
        for (int k = 0; k < 4; k++) begin
          if (4 * group + k < LANES) begin
            count = count + GROUP_W'(miss_1[4*group+k]);
          end
        end
        group_2[group] <= count;
      end
      tone_field_2 <= tone_field_1;
      tone_valid_2 <= tone_valid_1;
    end
  end

  // Add the groups
  logic [MISS_N_W-1:0] miss_n_3;
  logic                tone_field_3;
  logic                tone_valid_3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_n_3     <= '0;
      tone_field_3 <= 1'b0;
      tone_valid_3 <= 1'b0;
    end else begin
      logic [MISS_N_W-1:0] count;
      count = '0;
      for (int group = 0; group < GROUPS; group++) begin
        count = count + MISS_N_W'(group_2[group]);
      end
      miss_n_3     <= count;
      tone_field_3 <= tone_field_2;
      tone_valid_3 <= tone_valid_2;
    end
  end

  // Count misses over the window
  logic              tone_on;
  logic [ POS_W-1:0] tone_pos;
  logic [MISS_W-1:0] tone_acc;
  logic [MISS_W-1:0] tone_acc_next;
  logic              tone_last;
  logic [MISS_W-1:0] win_miss_4;
  logic              win_done_4;
  logic              tone_field_4;

  assign tone_on = set.zone.tone_window != '0;
  assign tone_acc_next = ((tone_pos == '0) ? '0 : tone_acc) + MISS_W'(miss_n_3);
  assign tone_last = tone_pos == win_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_pos     <= '0;
      tone_acc     <= '0;
      win_miss_4   <= '0;
      win_done_4   <= 1'b0;
      tone_field_4 <= 1'b0;
    end else begin
      tone_field_4 <= tone_field_3;
      win_done_4   <= 1'b0;
      if (!tone_field_3 || !tone_on) begin
        tone_pos <= '0;
        tone_acc <= '0;
      end else if (tone_valid_3) begin
        tone_acc <= tone_acc_next;
        tone_pos <= tone_last ? '0 : tone_pos + POS_W'(1);
        if (tone_last) begin
          win_miss_4 <= tone_acc_next;
          win_done_4 <= 1'b1;
        end
      end
    end
  end

  // Hold or release at the end of each window
  logic [CMP_W-1:0] win_scaled;
  logic [CMP_W-1:0] hold_scaled;
  logic [CMP_W-1:0] rel_scaled;
  logic             tone_held;

  assign win_scaled  = CMP_W'(win_miss_4) << FRAC_LOG;
  assign hold_scaled = CMP_W'(hold_lim_q) << LANES_LOG;
  assign rel_scaled  = CMP_W'(rel_lim_q) << LANES_LOG;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_held <= 1'b0;
    end else begin
      if (!tone_field_4 || !tone_on) begin
        tone_held <= 1'b0;
      end else if (win_done_4) begin
        if (win_scaled <= hold_scaled) begin
          tone_held <= 1'b1;
        end else if (win_scaled > rel_scaled) begin
          tone_held <= 1'b0;
        end
      end
    end
  end

  assign tone = loop_ctl.data_field && tone_on && tone_held;

`ifndef SYNTHESIS
  // Assertions
  assert_runaway_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) (set_load || !loop_ctl.gate) |=> !runaway);

  assert_tone_in_field :
  assert property (@(posedge clk) disable iff (!rst_n) tone |-> loop_ctl.data_field);

  assert_tone_off :
  assert property (@(posedge clk) disable iff (!rst_n) !tone_on |-> !tone);

  assert_window_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tone_pos != '0) |-> (tone_acc <= (MISS_W'(tone_pos) << LANES_LOG)));

  assert_held_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!tone_held && tone_field_4 && tone_on && !win_done_4) |=> !tone_held);

  assert_release_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tone_held && tone_field_4 && tone_on && !win_done_4) |=> tone_held);
`endif

endmodule
