// Equalizer FIR and slicer

module dsg_eq_fir
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  dsg_set_t                                                      set,
    input  logic                                                          dfe_valid,
    input  logic     [CFG.readers-1:0][         CFG.lanes-1:0][SMP_W-1:0] sample,
    input  logic     [CFG.readers-1:0]                                    reader_on,
    input  logic     [CFG.readers-1:0][          CFG.taps-1:0][TAP_W-1:0] tap,
    output logic     [CFG.readers-1:0][CFG.lanes+CFG.taps-2:0][SMP_W-1:0] window,
    output logic                                                          fir_valid,
    output logic     [  CFG.lanes-1:0][              EQ_W-1:0]            slice_sample,
    output logic     [  CFG.lanes-1:0][              EQ_W-1:0]            slice_level
);

  localparam int unsigned READERS = CFG.readers;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned TAPS = CFG.taps;
  localparam int unsigned HISTORY = TAPS - 1;
  localparam int unsigned WINDOW = LANES + HISTORY;
  localparam int unsigned TAP_GROUPS = (TAPS + 3) / 4;

  // FIR widths
  localparam int unsigned PRODUCT_W = TAP_W + SMP_W;
  localparam int unsigned GROUP_W = PRODUCT_W + 3;
  localparam int unsigned SUM_W = PRODUCT_W + 4;
  localparam int unsigned OUT_DROP = 8;
  localparam int unsigned OUT_ROUND = 128;

  // Slicer widths
  localparam int unsigned MAG_W = TGT_W;
  localparam int unsigned LEVEL_W = EQ_W + 1;
  localparam int unsigned THRESH_W = EQ_W + 3;

  typedef logic signed [SMP_W-1:0] sample_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Count the operands left after a number of 3:2 levels
  function automatic int unsigned operands_after(input int unsigned terms,
                                                 input int unsigned levels);
    int unsigned count;
    count = terms;
    for (int unsigned level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned compress_levels(input int unsigned terms);
    int unsigned levels;
    levels = 0;
    for (int unsigned count = terms; count > 2; count = operands_after(count, 1)) begin
      levels++;
    end
    return levels;
  endfunction

  // Build the input windows
  sample_t [READERS-1:0][HISTORY-1:0] history;
  sample_t [READERS-1:0][ WINDOW-1:0] reader_window;

  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      for (int j = 0; j < HISTORY; j++) begin
        window[r][j] = history[r][j];
        reader_window[r][j] = history[r][j];
      end
      for (int lane = 0; lane < LANES; lane++) begin
        window[r][HISTORY+lane] = reader_on[r] ? sample[r][lane] : '0;
        reader_window[r][HISTORY+lane] = sample[r][lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (dfe_valid) begin
      for (int r = 0; r < READERS; r++) begin
        for (int j = 0; j < HISTORY; j++) begin
          history[r][j] <= window[r][LANES+j];
        end
      end
    end
  end

  // Recode each tap into radix-4 digits
  // The taps come from registers and the samples from the port late in the
  // clock, so the digits are formed on the tap side and the sample only feeds
  // the row selects of every product.
  localparam int unsigned DIGITS = (TAP_W + 1) / 2;

  logic [READERS-1:0][TAPS-1:0][DIGITS-1:0] digit_one;
  logic [READERS-1:0][TAPS-1:0][DIGITS-1:0] digit_two;
  logic [READERS-1:0][TAPS-1:0][DIGITS-1:0] digit_neg;

  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      for (int i = 0; i < TAPS; i++) begin
        for (int d = 0; d < DIGITS; d++) begin
          logic high;
          logic mid;
          logic low;
          high = tap[r][i][2*d+1];
          mid = tap[r][i][2*d];
          low = (d == 0) ? 1'b0 : tap[r][i][2*d-1];
          digit_one[r][i][d] = mid ^ low;
          digit_two[r][i][d] = (high && !mid && !low) || (!high && mid && low);
          digit_neg[r][i][d] = high;
        end
      end
    end
  end

  // Multiply
  // A silenced reader's products are cleared at their register rather than
  // its samples ahead of the multipliers, to keep the reader mode off the
  // multiply path. Its history still takes zeros, as the window does.
  logic                                        fir_valid_1;
  product_t [READERS-1:0][LANES-1:0][TAPS-1:0] product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_valid_1 <= 1'b0;
      product     <= '0;
    end else begin
      fir_valid_1 <= dfe_valid;
      for (int r = 0; r < READERS; r++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int i = 0; i < TAPS; i++) begin
            logic signed [PRODUCT_W-1:0] sum;
            logic signed [PRODUCT_W-1:0] once;
            sum  = '0;
            once = PRODUCT_W'(reader_window[r][HISTORY+lane-i]);
            for (int d = 0; d < DIGITS; d++) begin
              logic signed [PRODUCT_W-1:0] row;
              row = digit_one[r][i][d] ? once : (digit_two[r][i][d] ? (once <<< 1) : '0);
              if (digit_neg[r][i][d]) begin
                row = ~row + PRODUCT_W'(1);
              end
              sum = sum + (row <<< (2 * d));
            end
            if (lane >= i && !reader_on[r]) begin
              product[r][lane][i] <= '0;
            end else begin
              product[r][lane][i] <= sum;
            end
          end
        end
      end
    end
  end

  // Sum the products of each lane in two stages
  logic             fir_valid_2;
  logic             fir_valid_3;
  sum_t [LANES-1:0] fir_sum;

  if (READERS == 1) begin : g_group_sum
    group_t [LANES-1:0][TAP_GROUPS-1:0] tap_group;

    // Sum taps in groups of four
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fir_valid_2 <= 1'b0;
        tap_group   <= '0;
      end else begin
        fir_valid_2 <= fir_valid_1;
        for (int lane = 0; lane < LANES; lane++) begin
          for (int group = 0; group < TAP_GROUPS; group++) begin
            logic signed [GROUP_W-1:0] sum;
            sum = (group == TAP_GROUPS - 1) ? GROUP_W'(OUT_ROUND) : '0;
            for (int i = 4 * group; i < 4 * group + 4; i++) begin
              if (i < TAPS) begin
                sum = sum + GROUP_W'(product[0][lane][i]);
              end
            end
            tap_group[lane][group] <= sum;
          end
        end
      end
    end

    // Sum the groups
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fir_valid_3 <= 1'b0;
        fir_sum     <= '0;
      end else begin
        fir_valid_3 <= fir_valid_2;
        for (int lane = 0; lane < LANES; lane++) begin
          logic signed [SUM_W-1:0] sum;
          sum = '0;
          for (int group = 0; group < TAP_GROUPS; group++) begin
            sum = sum + SUM_W'(tap_group[lane][group]);
          end
          fir_sum[lane] <= sum;
        end
      end
    end
  end else begin : g_carry_save
    // Every product of both readers and the rounding constant
    localparam int unsigned TERMS = READERS * TAPS + 1;
    localparam int unsigned LEVELS = compress_levels(TERMS);

    sum_t [LANES-1:0] partial_sum;
    sum_t [LANES-1:0] partial_carry;

    // Compress to a sum and a carry word
    // Sign-extended operands and carries that drop out of the top bit keep the
    // words exact modulo 2^SUM_W, and y always fits in SUM_W bits.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fir_valid_2   <= 1'b0;
        partial_sum   <= '0;
        partial_carry <= '0;
      end else begin
        fir_valid_2 <= fir_valid_1;
        for (int lane = 0; lane < LANES; lane++) begin
          sum_t [LEVELS:0][TERMS-1:0] operand;
          operand = '0;
          for (int r = 0; r < READERS; r++) begin
            for (int i = 0; i < TAPS; i++) begin
              operand[0][r*TAPS+i] = SUM_W'(product[r][lane][i]);
            end
          end
          operand[0][TERMS-1] = SUM_W'(OUT_ROUND);
          for (int level = 0; level < LEVELS; level++) begin
            int unsigned count;
            int unsigned triples;
            count   = operands_after(TERMS, level);
            triples = count / 3;
            for (int k = 0; k < TERMS / 3; k++) begin
              if (k < triples) begin
                sum_t a;
                sum_t b;
                sum_t c;
                a = operand[level][3*k];
                b = operand[level][3*k+1];
                c = operand[level][3*k+2];
                operand[level+1][2*k] = a ^ b ^ c;
                operand[level+1][2*k+1] = ((a & b) | (a & c) | (b & c)) <<< 1;
              end
            end
            for (int k = 0; k < 2; k++) begin
              if (k < count % 3) begin
                operand[level+1][2*triples+k] = operand[level][3*triples+k];
              end
            end
          end
          partial_sum[lane]   <= operand[LEVELS][0];
          partial_carry[lane] <= operand[LEVELS][1];
        end
      end
    end

    // Add the two words
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fir_valid_3 <= 1'b0;
        fir_sum     <= '0;
      end else begin
        fir_valid_3 <= fir_valid_2;
        for (int lane = 0; lane < LANES; lane++) begin
          fir_sum[lane] <= partial_sum[lane] + partial_carry[lane];
        end
      end
    end
  end

  assign fir_valid = fir_valid_3;

  // Sort the target magnitudes
  logic [MAG_W-1:0] mag_p;
  logic [MAG_W-1:0] mag_q;
  logic [MAG_W-1:0] mag_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_p <= '0;
      mag_q <= '0;
      mag_r <= '0;
    end else begin
      logic [MAG_W-1:0] m0;
      logic [MAG_W-1:0] m1;
      logic [MAG_W-1:0] m2;
      logic             above_10;
      logic             above_21;
      logic             above_20;
      m0 = set.zone.target_g0[TGT_W-1] ? MAG_W'(-set.zone.target_g0) : MAG_W'(set.zone.target_g0);
      m1 = set.zone.target_g1[TGT_W-1] ? MAG_W'(-set.zone.target_g1) : MAG_W'(set.zone.target_g1);
      m2 = set.zone.target_g2[TGT_W-1] ? MAG_W'(-set.zone.target_g2) : MAG_W'(set.zone.target_g2);

      // Compare every pair at once and select, giving the order of three swaps in turn
      above_10 = m1 > m0;
      above_21 = m2 > m1;
      above_20 = m2 > m0;
      if (above_20 && above_21) begin
        mag_p <= m2;
        mag_q <= above_10 ? m1 : m0;
        mag_r <= above_10 ? m0 : m1;
      end else if (above_10) begin
        mag_p <= m1;
        mag_q <= above_20 ? m2 : m0;
        mag_r <= above_20 ? m0 : m2;
      end else begin
        mag_p <= m0;
        mag_q <= above_21 ? m2 : m1;
        mag_r <= above_21 ? m1 : m2;
      end
    end
  end

  // Form the positive levels
  logic        [LEVEL_W-1:0] level_7_pre;
  logic        [LEVEL_W-1:0] level_6_pre;
  logic        [LEVEL_W-1:0] level_5_pre;
  logic signed [  LEVEL_W:0] level_4_pre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_7_pre <= '0;
      level_6_pre <= '0;
      level_5_pre <= '0;
      level_4_pre <= '0;
    end else begin
      level_7_pre <= LEVEL_W'(mag_p) + LEVEL_W'(mag_q) + LEVEL_W'(mag_r);
      level_6_pre <= LEVEL_W'(mag_p) + LEVEL_W'(mag_q) - LEVEL_W'(mag_r);
      level_5_pre <= LEVEL_W'(mag_p) - LEVEL_W'(mag_q) + LEVEL_W'(mag_r);
      level_4_pre <= $signed({2'b00, mag_p}) - $signed({2'b00, mag_q}) - $signed({2'b00, mag_r});
    end
  end

  // Form the thresholds
  logic [         3:0][LEVEL_W-1:0] level;
  logic [THRESH_W-1:0]              thresh_45;
  logic [THRESH_W-1:0]              thresh_56;
  logic [THRESH_W-1:0]              thresh_67;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level     <= '0;
      thresh_45 <= '0;
      thresh_56 <= '0;
      thresh_67 <= '0;
    end else begin
      logic [LEVEL_W-1:0] level_4;
      level_4 = level_4_pre[LEVEL_W] ? LEVEL_W'(-level_4_pre) : LEVEL_W'(level_4_pre);
      level[0]  <= level_4;
      level[1]  <= level_5_pre;
      level[2]  <= level_6_pre;
      level[3]  <= level_7_pre;
      thresh_45 <= THRESH_W'(level_4) + THRESH_W'(level_5_pre);
      thresh_56 <= THRESH_W'(level_5_pre) + THRESH_W'(level_6_pre);
      thresh_67 <= THRESH_W'(level_6_pre) + THRESH_W'(level_7_pre);
    end
  end

  // Slice
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [  SUM_W-1:0] scaled;
      logic signed [   EQ_W-1:0] value;
      logic signed [ THRESH_W:0] twice;
      logic        [LEVEL_W-1:0] magnitude;
      scaled = fir_sum[lane] >>> OUT_DROP;
      if (scaled > SUM_W'(63)) begin
        value = 7'sd63;
      end else if (scaled < -SUM_W'(64)) begin
        value = -7'sd64;
      end else begin
        value = scaled[EQ_W-1:0];
      end
      twice = (THRESH_W + 1)'(value) <<< 1;
      if (value < 0) begin
        twice = -twice;
      end
      if (twice > $signed({1'b0, thresh_67})) begin
        magnitude = level[3];
      end else if (twice > $signed({1'b0, thresh_56})) begin
        magnitude = level[2];
      end else if (twice > $signed({1'b0, thresh_45})) begin
        magnitude = level[1];
      end else begin
        magnitude = level[0];
      end
      slice_sample[lane] = value;
      slice_level[lane]  = (value < 0) ? EQ_W'(-magnitude) : EQ_W'(magnitude);
    end
  end

`ifndef SYNTHESIS
  // Shadow of the plain lane sums
  sum_t [LANES-1:0] direct_sum_1;
  sum_t [LANES-1:0] direct_sum_2;
  logic [      1:0] settle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direct_sum_1 <= '0;
      direct_sum_2 <= '0;
      settle       <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [SUM_W-1:0] sum;
        sum = SUM_W'(OUT_ROUND);
        for (int r = 0; r < READERS; r++) begin
          for (int i = 0; i < TAPS; i++) begin
            sum = sum + SUM_W'(product[r][lane][i]);
          end
        end
        direct_sum_1[lane] <= sum;
      end
      direct_sum_2 <= direct_sum_1;
      settle       <= {settle[0], 1'b1};
    end
  end

  // Assertions
  assert_lane_sum_exact :
  assert property (@(posedge clk) disable iff (!rst_n) settle[1] |-> (fir_sum == direct_sum_2));
`endif

endmodule
