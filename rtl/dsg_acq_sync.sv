// Sync mark search on the equalized samples

// Assertions are disabled by the reset, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_acq_sync
  import dsg_pkg::*;
  import dsg_acq_table_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  dsg_set_t                                 set,
    input  logic                                     eq_valid,
    input  logic     [      CFG.lanes-1:0][EQ_W-1:0] eq_sample,
    input  logic     [      CFG.lanes-1:0]           eq_erasure,
    input  logic                                     gate_take,
    input  logic                                     search,
    input  logic                                     take,
    input  logic                                     track,
    output logic                                     found,
    output logic                                     found_sm2,
    output logic     [$clog2(CFG.lanes):0]           found_pos,
    output logic                                     window_done,
    output logic                                     window_found,
    output logic     [                2:0]           window_shift,
    output logic                                     sm1_closed,
    output logic                                     sync_closed
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned POS_W = LANE_W + 1;
  localparam int unsigned MARK_MAX = 32;
  localparam int unsigned MARK_IDX_W = 6;
  localparam int unsigned HIST_SAMPLES = LANES + MARK_MAX;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned BOUND_W = EQ_W + 1;
  localparam int unsigned INDEX_W = 13;
  localparam int unsigned PRBS_W = 8;
  localparam int unsigned WINDOW_WAIT_W = INDEX_W - LANE_W;
  localparam int unsigned SPAN = 2 * LANES;
  localparam int unsigned CHOICES = 5;
  // The SM2 countdown runs from clock m+6 to clock c2+3, three clocks fewer
  // than the eq clocks from m to c2
  localparam int unsigned WINDOW_LEAD = 3;
  // Sync latency in bits: three clocks of sample pipeline past the gate synchronizer and
  // the sequencer's gate register, and the equalizer's main cursor, which places a bit
  // C - 1 samples late
  localparam int unsigned SYNC_LATENCY = 3 * LANES + (CFG.taps - 1) / 2 - 1;
  localparam int unsigned PLACE_W = 12;
  localparam int unsigned CLOCK_W = PLACE_W - LANE_W;

  typedef enum logic [0:0] {
    MARK_SM1 = 1'b0,
    MARK_SM2 = 1'b1
  } mark_e;

  localparam logic [127:0] PRBS_PERIOD_BITS = {ACQ_PRBS[0], ACQ_PRBS};
  logic [127:0] prbs_period;

  assign prbs_period = PRBS_PERIOD_BITS;

  function automatic logic [PRBS_W-1:0] mod127(input logic [INDEX_W-1:0] x);
    logic [PRBS_W-1:0] folded;
    folded = PRBS_W'(x[INDEX_W-1:7]) + PRBS_W'(x[6:0]);
    folded = (folded >= PRBS_W'(ACQ_PRBS_PERIOD)) ? folded - PRBS_W'(ACQ_PRBS_PERIOD) : folded;
    folded = (folded >= PRBS_W'(ACQ_PRBS_PERIOD)) ? folded - PRBS_W'(ACQ_PRBS_PERIOD) : folded;
    return folded;
  endfunction

  // Earliest of the fewest errors among three windows, leaving out those past the window's end
  function automatic logic [1:0] best_of_three(
      input logic [COUNT_W-1:0] c0, input logic [COUNT_W-1:0] c1, input logic [COUNT_W-1:0] c2,
      input logic v1, input logic v2);
    logic take1;
    logic take2;
    take1 = v1 && c1 < c0;
    take2 = v2 && c2 < c0 && (!v1 || c2 < c1);
    if (take2) return 2'd2;
    if (take1) return 2'd1;
    return 2'd0;
  endfunction

  // Mark length and the gap bits before SM2
  logic [MARK_IDX_W-1:0] mark_len;
  logic [           6:0] gap_newer;
  logic [           6:0] gap_older;
  logic [   INDEX_W-1:0] window_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_len    <= '0;
      gap_newer   <= '0;
      gap_older   <= '0;
      window_base <= '0;
    end else begin
      mark_len <= (set.glb.sm_len > MARK_IDX_W'(MARK_MAX)) ? MARK_IDX_W'(MARK_MAX) : set.glb.sm_len;
      gap_newer <= 7'(mod127(INDEX_W'(set.zone.gap_len) - INDEX_W'(1)));
      gap_older <= 7'(mod127(INDEX_W'(set.zone.gap_len) - INDEX_W'(2)));
      // Last SM2 window after SM1, with the clocks of the lead folded in
      window_base <= INDEX_W'(set.zone.gap_len) + INDEX_W'(mark_len) + INDEX_W'(2)
                     - INDEX_W'(WINDOW_LEAD * LANES);
    end
  end

  // Window places in bits counted from the gate's clock, latency included
  logic [PLACE_W-1:0] sm1_place;
  logic [PLACE_W-1:0] gap_mark;
  logic [        5:0] window;
  logic [PLACE_W-1:0] sm1_first;
  logic [PLACE_W-1:0] sm1_last;
  logic [PLACE_W-1:0] sm2_place;
  logic [PLACE_W-1:0] sm2_early;
  logic [PLACE_W-1:0] sm2_last;
  logic [PLACE_W-1:0] sm1_after;
  logic [PLACE_W-1:0] sm2_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm1_place <= '0;
      gap_mark  <= '0;
      window    <= '0;
      sm1_first <= '0;
      sm1_last  <= '0;
      sm2_place <= '0;
      sm2_early <= '0;
      sm2_last  <= '0;
      sm1_after <= '0;
      sm2_first <= '0;
    end else begin
      sm1_place <= PLACE_W'(set.zone.preamble_len) + PLACE_W'(mark_len)
                   + PLACE_W'(SYNC_LATENCY - 1);
      gap_mark <= PLACE_W'(set.zone.gap_len) + PLACE_W'(mark_len);
      window <= set.zone.sync_window;
      sm1_first <= sm1_place - PLACE_W'(window);
      sm1_last <= sm1_place + PLACE_W'(window);
      sm2_place <= sm1_place + gap_mark;
      sm2_early <= sm2_place - PLACE_W'(window);
      sm2_last <= sm2_place + PLACE_W'(window);
      sm1_after <= sm1_last + 1'b1;
      // SM2's window opens only after SM1's has closed
      sm2_first <= (sm2_early > sm1_last) ? sm2_early : sm1_after;
    end
  end

  // Clocks since the gate was taken
  logic [CLOCK_W-1:0] since_gate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_gate <= '0;
    end else if (gate_take) begin
      since_gate <= CLOCK_W'(1);
    end else if (since_gate != '1) begin
      since_gate <= since_gate + 1'b1;
    end
  end

  // Window lanes of this clock for both marks, and the clocks of their last positions
  logic [        1:0]            window_open;
  logic [        1:0]            window_starts;
  logic [        1:0]            window_ends;
  logic [PLACE_W-1:0]            first_place   [2];
  logic [PLACE_W-1:0]            last_place    [2];
  logic [        1:0][LANES-1:0] window_lanes;

  assign first_place[MARK_SM1] = sm1_first;
  assign first_place[MARK_SM2] = sm2_first;
  assign last_place[MARK_SM1]  = sm1_last;
  assign last_place[MARK_SM2]  = sm2_last;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      window_starts[k] = since_gate == first_place[k][PLACE_W-1:LANE_W];
      window_ends[k]   = since_gate == last_place[k][PLACE_W-1:LANE_W];
      for (int o = 0; o < LANES; o++) begin
        window_lanes[k][o] = (window_starts[k] || window_open[k])
            && (!window_starts[k] || LANE_W'(o) >= first_place[k][LANE_W-1:0])
            && (!window_ends[k] || LANE_W'(o) <= last_place[k][LANE_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        window_open[k] <= !gate_take && (window_starts[k] || window_open[k]) && !window_ends[k];
      end
    end
  end

  // Marks with the two known bits before them
  logic [MARK_MAX+1:0] mark_ext[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_ext <= '{default: '0};
    end else begin
      logic [MARK_MAX+1:0] mask;
      logic [         1:0] gap_bits;
      mask = ((MARK_MAX + 2)'(1) << mark_len) - 1'b1;
      gap_bits = {prbs_period[gap_older], prbs_period[gap_newer]};
      mark_ext[MARK_SM1] <= (MARK_MAX + 2)'(set.glb.sm1) & mask;
      mark_ext[MARK_SM2] <= ((MARK_MAX + 2)'(set.glb.sm2) & mask)
                            | ((MARK_MAX + 2)'(gap_bits) << mark_len);
    end
  end

  // Expected samples, then their bounds
  logic signed [    EQ_W-1:0] expected  [2][MARK_MAX];
  logic signed [ BOUND_W-1:0] bound_low [2][MARK_MAX];
  logic signed [ BOUND_W-1:0] bound_high[2][MARK_MAX];
  logic        [MARK_MAX-1:0] mark_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected   <= '{default: '0};
      bound_low  <= '{default: '0};
      bound_high <= '{default: '0};
      mark_mask  <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        for (int j = 0; j < MARK_MAX; j++) begin
          expected[k][j] <= target_level(
              set.zone.target_g0,
              set.zone.target_g1,
              set.zone.target_g2,
              {
                mark_ext[k][j], mark_ext[k][j+1], mark_ext[k][j+2]
              }
          );
          bound_low[k][j] <= BOUND_W'(expected[k][j]) - BOUND_W'(set.zone.sync_margin);
          bound_high[k][j] <= BOUND_W'(expected[k][j]) + BOUND_W'(set.zone.sync_margin);
        end
      end
      for (int j = 0; j < MARK_MAX; j++) begin
        mark_mask[j] <= j < int'(mark_len);
      end
    end
  end

  // Sample history with its erasure flags, newest first
  logic signed [        EQ_W-1:0]            hist        [HIST_SAMPLES];
  logic        [HIST_SAMPLES-1:0]            hist_erased;
  logic                                      search_1;
  logic        [             1:0][LANES-1:0] window_1;
  logic        [             1:0]            closing_1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist        <= '{default: '0};
      hist_erased <= '0;
      search_1    <= 1'b0;
      window_1    <= '0;
      closing_1   <= '0;
    end else begin
      search_1  <= eq_valid && search;
      window_1  <= window_lanes;
      closing_1 <= gate_take ? 2'b00 : window_ends;
      if (eq_valid) begin
        for (int a = 0; a < HIST_SAMPLES; a++) begin
          if (a < LANES) begin
            hist[a]        <= eq_sample[LANES-1-a];
            hist_erased[a] <= eq_erasure[LANES-1-a];
          end else begin
            hist[a]        <= hist[a-LANES];
            hist_erased[a] <= hist_erased[a-LANES];
          end
        end
      end
    end
  end

  // Erased samples and errors outside the margin, per mark, end lane and mark bit
  logic [MARK_MAX-1:0]            err       [2][LANES];
  logic                           search_2;
  logic [         1:0][LANES-1:0] window_2;
  logic [         1:0]            closing_2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err       <= '{default: '0};
      search_2  <= 1'b0;
      window_2  <= '0;
      closing_2 <= '0;
    end else begin
      search_2  <= search_1;
      window_2  <= window_1;
      closing_2 <= gate_take ? 2'b00 : closing_1;
      for (int k = 0; k < 2; k++) begin
        for (int o = 0; o < LANES; o++) begin
          for (int j = 0; j < MARK_MAX; j++) begin
            logic signed [BOUND_W-1:0] sample;
            sample = BOUND_W'(hist[LANES-1-o+j]);
            err[k][o][j] <= mark_mask[j] && (hist_erased[LANES-1-o+j]
                || sample < bound_low[k][j] || sample > bound_high[k][j]);
          end
        end
      end
    end
  end

  // Error counts
  logic [1:0][LANES-1:0][COUNT_W-1:0] count;
  logic                               search_3;
  logic [1:0][LANES-1:0]              window_3;
  logic [1:0]                         closing_3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count     <= '0;
      search_3  <= 1'b0;
      window_3  <= '0;
      closing_3 <= '0;
    end else begin
      search_3  <= search_2;
      window_3  <= window_2;
      closing_3 <= gate_take ? 2'b00 : closing_2;
      for (int k = 0; k < 2; k++) begin
        for (int o = 0; o < LANES; o++) begin
          logic [COUNT_W-1:0] total;
          total = '0;
          for (int j = 0; j < MARK_MAX; j++) begin
            total = total + COUNT_W'(err[k][o][j]);
          end
          count[k][o] <= total;
        end
      end
    end
  end

  // Hits inside the windows, with the counts kept one clock for the windows that follow
  logic [1:0][LANES-1:0]              hit;
  logic [1:0][LANES-1:0][COUNT_W-1:0] count_q;
  logic                               search_4;
  logic [1:0][LANES-1:0]              window_4;
  logic [1:0]                         closing_4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit       <= '0;
      count_q   <= '0;
      search_4  <= 1'b0;
      window_4  <= '0;
      closing_4 <= '0;
    end else begin
      search_4  <= search_3;
      count_q   <= count;
      window_4  <= window_3;
      closing_4 <= gate_take ? 2'b00 : closing_3;
      for (int k = 0; k < 2; k++) begin
        for (int o = 0; o < LANES; o++) begin
          hit[k][o] <= search_3 && window_3[k][o] && count[k][o] <= COUNT_W'(set.zone.sync_tol);
        end
      end
    end
  end

  // Windows that have closed in this sector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm1_closed  <= 1'b0;
      sync_closed <= 1'b0;
    end else if (gate_take) begin
      sm1_closed  <= 1'b0;
      sync_closed <= 1'b0;
    end else begin
      sm1_closed  <= sm1_closed || closing_4[MARK_SM1];
      sync_closed <= sync_closed || closing_4[MARK_SM2];
    end
  end

  // Counts of two clocks side by side, the older clock in the low lanes
  logic [1:0][SPAN-1:0][COUNT_W-1:0] span;
  logic [1:0][SPAN-1:0]              span_inside;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int e = 0; e < SPAN; e++) begin
        span[k][e]        = (e < LANES) ? count_q[k][e] : count[k][e-LANES];
        span_inside[k][e] = (e < LANES) ? window_4[k][e] : window_3[k][e-LANES];
      end
    end
  end

  // Best window among the first hit and the two windows after it
  logic             pick_sm2;
  logic [POS_W-1:0] pick_pos;

  always_comb begin
    logic [LANES-1:0] first;
    logic [LANES-1:0] hits;
    pick_sm2 = !(|hit[MARK_SM1]);
    hits     = pick_sm2 ? hit[MARK_SM2] : hit[MARK_SM1];
    first    = hits & ~(hits - 1'b1);
    pick_pos = '0;
    for (int o = 0; o < LANES; o++) begin
      logic [1:0] step;
      step = best_of_three(
        span[pick_sm2][o],
        span[pick_sm2][o+1],
        span[pick_sm2][o+2],
        span_inside[pick_sm2][o+1],
        span_inside[pick_sm2][o+2]
      );
      if (first[o]) pick_pos = POS_W'(o) + POS_W'(step);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found     <= 1'b0;
      found_sm2 <= 1'b0;
      found_pos <= '0;
    end else begin
      found     <= search_4 && (|hit);
      found_sm2 <= pick_sm2;
      found_pos <= pick_pos;
    end
  end

  // SM2 window after a taken SM1
  logic [      INDEX_W-1:0] window_end;
  logic                     armed;
  logic [WINDOW_WAIT_W-1:0] window_wait;
  logic [       LANE_W-1:0] window_lane;

  assign window_end = window_base + INDEX_W'(found_pos);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed       <= 1'b0;
      window_wait <= '0;
      window_lane <= '0;
    end else begin
      if (take && found && !found_sm2) begin
        armed       <= 1'b1;
        window_wait <= window_end[INDEX_W-1:LANE_W];
        window_lane <= window_end[LANE_W-1:0];
      end else if (!track || window_wait == '0) begin
        armed <= 1'b0;
      end else begin
        window_wait <= window_wait - 1'b1;
      end
    end
  end

  // Five SM2 counts around the expected end, earliest of the fewest within tolerance
  logic               window_hit;
  logic [        2:0] window_pick;
  logic [CHOICES-1:0] window_wins;

  always_comb begin
    logic [COUNT_W-1:0] choice [CHOICES];
    logic [CHOICES-1:0] in_tol;
    for (int d = 0; d < CHOICES; d++) begin
      logic [LANE_W:0] index;
      index     = (LANE_W + 1)'(window_lane) + (LANE_W + 1)'(LANES - 4) + (LANE_W + 1)'(d);
      choice[d] = span[MARK_SM2][index];
      in_tol[d] = choice[d] <= COUNT_W'(set.zone.sync_tol);
    end

    // Compare every pair at once rather than in a chain
    for (int d = 0; d < CHOICES; d++) begin
      window_wins[d] = in_tol[d];
      for (int other = 0; other < CHOICES; other++) begin
        if (other < d && in_tol[other] && choice[d] >= choice[other]) window_wins[d] = 1'b0;
        if (other > d && in_tol[other] && choice[d] > choice[other]) window_wins[d] = 1'b0;
      end
    end
    window_hit  = |in_tol;
    window_pick = '0;
    for (int d = 0; d < CHOICES; d++) begin
      if (window_wins[d]) window_pick = window_pick | 3'(d);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_done  <= 1'b0;
      window_found <= 1'b0;
      window_shift <= '0;
    end else begin
      window_done  <= armed && track && window_wait == '0;
      window_found <= window_hit;
      window_shift <= window_pick;
    end
  end

  // Inputs and bits that this unit does not read
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{set};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // Sector bookkeeping and the first hit for the checks below
  logic             taken;
  logic             sm1_taken;
  logic [POS_W-1:0] first_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pos <= '0;
    end else begin
      logic [LANES-1:0] hits;
      hits = (|hit[MARK_SM1]) ? hit[MARK_SM1] : hit[MARK_SM2];
      first_pos <= '0;
      for (int o = LANES - 1; o >= 0; o--) begin
        if (hits[o]) first_pos <= POS_W'(o);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken     <= 1'b0;
      sm1_taken <= 1'b0;
    end else begin
      if (take) begin
        taken     <= 1'b1;
        sm1_taken <= !found_sm2;
      end else if (!search && !track) begin
        taken     <= 1'b0;
        sm1_taken <= 1'b0;
      end
    end
  end

  // Window of the chosen position
  logic pick_inside;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_inside <= 1'b0;
    end else begin
      pick_inside <= span_inside[pick_sm2][pick_pos];
    end
  end

  a_take_found :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (found && search))
  else $error("mark taken without a found decision in SEARCH");

  a_found_searched :
  assert property (@(posedge clk) disable iff (!rst_n) found |-> $past(search, 5))
  else $error("found decision for an eq clock that was not searched");

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !taken)
  else $error("second mark taken in one sector");

  a_window_after_sm1 :
  assert property (@(posedge clk) disable iff (!rst_n) window_done |-> sm1_taken)
  else $error("SM2 window decided without a taken SM1");

  a_window_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) window_done |-> $past(track))
  else $error("SM2 window decided outside WAIT");

  a_window_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    (armed && track && window_wait == '0) |-> $onehot0(
      window_wins
  ))
  else $error("more than one SM2 window chosen");

  a_pick_near_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    found |-> (found_pos >= first_pos && found_pos <= first_pos + POS_W'(2)))
  else $error("chosen window not within two bits after the first hit");

  a_found_inside :
  assert property (@(posedge clk) disable iff (!rst_n) found |-> pick_inside)
  else $error("mark found outside its window");

  a_hit_inside :
  assert property (@(posedge clk) disable iff (!rst_n) (hit & ~$past(window_3)) == '0)
  else $error("hit outside its window");

  a_sync_closed_clock :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sync_closed
  ) |-> $past(
      window_ends[MARK_SM2], 5
  ))
  else $error("SM2 window closed in the wrong clock");

  a_sync_closed_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    (closing_4[MARK_SM2] && !gate_take) |=> sync_closed)
  else $error("SM2 window closing missed");

  a_sm1_closed_clock :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sm1_closed
  ) |-> $past(
      window_ends[MARK_SM1], 5
  ))
  else $error("SM1 window closed in the wrong clock");

  for (genvar k = 0; k < 2; k++) begin : g_count_check
    for (genvar o = 0; o < LANES; o++) begin : g_lane
      a_count_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
        search_3 |-> (count[k][o] <= COUNT_W'(mark_len)))
      else $error("error count above the mark length");

      a_erased_error :
      assert property (@(posedge clk) disable iff (!rst_n) ($past(
          mark_mask & hist_erased[LANES-1-o+:MARK_MAX]
      ) & ~err[k][o]) == '0)
      else $error("erased sample in the mark not counted as an error");
    end
  end
`endif

endmodule
// verilator lint_on SYNCASYNCNET
