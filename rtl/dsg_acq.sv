// Read-gate sequencer

// Assertions are disabled by the reset, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_acq
  import dsg_pkg::*;
  import dsg_acq_table_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE,
    parameter type cap_req_t = dsg_cap_req_t,
    parameter type cap_rsp_t = dsg_cap_rsp_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  dsg_set_t                                 set,
    input  logic                                     read_gate,
    input  logic                                     write_gate,
    input  logic                                     zone_busy,
    input  logic                                     srv_hold,
    input  dsg_corr_t                                corr,
    input  dsg_rd_info_t                             rd_info,
    input  logic                                     fallback,
    input  logic                                     eq_valid,
    input  logic          [CFG.lanes-1:0][ EQ_W-1:0] eq_sample,
    input  logic          [CFG.lanes-1:0][ EQ_W-1:0] eq_level,
    input  logic          [CFG.lanes-1:0][ERR_W-1:0] eq_err,
    input  logic          [CFG.lanes-1:0]            eq_erasure,
    output dsg_loop_ctl_t                            loop_ctl,
    output logic          [CFG.lanes-1:0]            ref_valid,
    output logic          [CFG.lanes-1:0][ EQ_W-1:0] ref_level,
    output logic                                     ref_preamble,
    output cap_req_t                                 cap_req,
    output logic          [CFG.lanes-1:0][   EQ_W:0] cap_sample,
    input  cap_rsp_t                                 cap_rsp,
    output logic                                     idle
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned MARK_MAX = 32;
  localparam int unsigned MARK_IDX_W = 6;
  localparam int unsigned MARK_POS_W = LANE_W + 1;
  localparam int unsigned BEATS = SLOT_BITS / LANES;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned POS_W = 12;
  localparam int unsigned INDEX_W = 13;
  localparam int unsigned DELAY = 6;
  localparam int unsigned SETTLE = 10;
  localparam int unsigned TONE_SLACK = 16;
  localparam int unsigned TONE_HOLD = 32 / LANES / 2 + 1;
  localparam int unsigned TONE_RUN_W = 4;
  localparam int unsigned TONE_W = 10;
  localparam int unsigned CAP_W = EQ_W + 1;
  localparam int unsigned PRBS_W = 8;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_OPEN,
    ST_ANSWER,
    ST_TONE,
    ST_SETTLE,
    ST_SEARCH,
    ST_WAIT,
    ST_DATA
  } state_e;

  // One period of the gap sequence, padded to a power of two so that every index is defined
  localparam logic [127:0] PRBS_PERIOD_BITS = {ACQ_PRBS[0], ACQ_PRBS};
  logic [127:0] prbs_period;

  assign prbs_period = PRBS_PERIOD_BITS;

  // Zone fields in use
  logic signed [TGT_W-1:0] target_g0;
  logic signed [TGT_W-1:0] target_g1;
  logic signed [TGT_W-1:0] target_g2;
  logic        [     10:0] gap_len;
  logic        [      9:0] preamble_len;
  logic        [      9:0] lock_timeout;
  logic        [      7:0] eq_err_thresh;

  function automatic logic [PRBS_W-1:0] mod127(input logic [INDEX_W-1:0] x);
    logic [PRBS_W-1:0] folded;
    folded = PRBS_W'(x[INDEX_W-1:7]) + PRBS_W'(x[6:0]);
    folded = (folded >= PRBS_W'(ACQ_PRBS_PERIOD)) ? folded - PRBS_W'(ACQ_PRBS_PERIOD) : folded;
    folded = (folded >= PRBS_W'(ACQ_PRBS_PERIOD)) ? folded - PRBS_W'(ACQ_PRBS_PERIOD) : folded;
    return folded;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [EQ_W-1:0] level_of(input logic [2:0] bits);
    return target_level(target_g0, target_g1, target_g2, bits);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Mark length
  logic [MARK_IDX_W-1:0] mark_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_len <= '0;
    end else begin
      mark_len <= (set.glb.sm_len > MARK_IDX_W'(MARK_MAX)) ? MARK_IDX_W'(MARK_MAX) : set.glb.sm_len;
    end
  end

  // Zone constants, registered
  logic [        3:0][EQ_W-1:0] pre_level;
  logic [        7:0][EQ_W-1:0] bit_level;
  logic [INDEX_W-1:0]           known_end;
  logic [INDEX_W-1:0]           sm2_last;
  logic [ TONE_W-1:0]           tone_limit;
  logic [ GEAR_W-1:0]           settle_limit;

  assign target_g0     = set.zone.target_g0;
  assign target_g1     = set.zone.target_g1;
  assign target_g2     = set.zone.target_g2;
  assign gap_len       = set.zone.gap_len;
  assign preamble_len  = set.zone.preamble_len;
  assign lock_timeout  = set.zone.lock_timeout;
  assign eq_err_thresh = set.zone.eq_err_thresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_level <= '0;
      bit_level <= '0;
      known_end <= '0;
      sm2_last <= '0;
      tone_limit <= '0;
      settle_limit <= '0;
    end else begin
      for (int b = 0; b < 8; b++) begin
        bit_level[b] <= level_of(3'(b));
      end
      pre_level[0] <= level_of(3'b100);
      pre_level[1] <= level_of(3'b110);
      pre_level[2] <= level_of(3'b011);
      pre_level[3] <= level_of(3'b001);
      known_end    <= INDEX_W'(gap_len) + INDEX_W'(mark_len);
      sm2_last     <= INDEX_W'(gap_len) + INDEX_W'(mark_len) - 1'b1;
      tone_limit   <= TONE_W'(preamble_len >> LANE_W) + TONE_W'(TONE_SLACK);
      settle_limit <= GEAR_W'(SETTLE) + GEAR_W'(reader_wait(set.zone, CFG));
    end
  end

  // Sequencer state
  state_e                    state;
  state_e                    state_next;
  logic                      read_gate_reg;
  logic                      write_gate_reg;
  logic                      gate_q;
  logic                      gate_rise;
  dsg_end_e                  refusal;
  logic                      refusal_set;
  logic     [    TONE_W-1:0] tone_count;
  logic     [TONE_RUN_W-1:0] tone_run;
  logic                      tone_ok;
  logic     [    GEAR_W-1:0] step_count;
  logic     [     POS_W-1:0] pos;
  logic     [     POS_W-1:0] data_clock;
  logic     [    LANE_W-1:0] data_lane;
  logic     [    BEAT_W-1:0] beat_count;
  logic                      framed_sm2;
  logic     [           1:0] lock_q;
  logic                      pre_refs;
  logic                      gap_refs;
  logic     [   INDEX_W-1:0] gap_base;
  logic     [    PRBS_W-1:0] gap_ptr;
  logic                      preamble_q;

  assign gate_rise = read_gate_reg && !gate_q;

  // Lock check
  logic       lock_hit;
  logic [1:0] lock_rot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_hit <= 1'b0;
      lock_rot <= '0;
    end else begin
      logic       err_ok;
      logic [3:0] match;
      err_ok = 1'b1;
      match  = '1;
      for (int l = 0; l < LANES; l++) begin
        logic signed [ERR_W-1:0] err;
        logic        [ERR_W-1:0] err_abs;
        err     = $signed(eq_err[l]);
        err_abs = err[ERR_W-1] ? ERR_W'(-err) : ERR_W'(err);
        if (err_abs > eq_err_thresh) begin
          err_ok = 1'b0;
        end
        for (int q = 0; q < 4; q++) begin
          if (eq_level[l] != pre_level[(l+q)%4]) match[q] = 1'b0;
        end
      end
      lock_hit <= eq_valid && (state == ST_SETTLE) && (step_count >= settle_limit) && err_ok
                  && (match != '0);
      lock_rot <= match[0] ? 2'd0 : match[1] ? 2'd1 : match[2] ? 2'd2 : 2'd3;
    end
  end

  // Sync search
  logic                  found;
  logic                  found_sm2;
  logic [MARK_POS_W-1:0] found_pos;
  logic                  sync_take;
  logic                  window_done;
  logic                  window_found;
  logic [           2:0] window_shift;
  logic                  sm1_closed;
  logic                  sync_closed;

  dsg_acq_sync #(
      .CFG(CFG)
  ) u_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .set         (set),
      .eq_valid    (eq_valid),
      .eq_sample   (eq_sample),
      .eq_erasure  (eq_erasure),
      .gate_take   (state == ST_IDLE && gate_rise),
      .search      (state == ST_SEARCH),
      .take        (sync_take),
      .track       (state == ST_WAIT),
      .found       (found),
      .found_sm2   (found_sm2),
      .found_pos   (found_pos),
      .window_done (window_done),
      .window_found(window_found),
      .window_shift(window_shift),
      .sm1_closed  (sm1_closed),
      .sync_closed (sync_closed)
  );

  // Data field start, in samples after lane 0 of the mark's clock
  logic [INDEX_W-1:0] data_offset;

  assign data_offset = INDEX_W'(found_pos) + 1'b1 + (found_sm2 ? '0 : known_end);

  // Capture delay line
  logic [LANES-1:0][CAP_W-1:0] delay_line[DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_line <= '{default: '0};
    end else begin
      for (int l = 0; l < LANES; l++) begin
        delay_line[0][l] <= {eq_erasure[l], eq_sample[l]};
      end
      for (int d = 1; d < DELAY; d++) begin
        delay_line[d] <= delay_line[d-1];
      end
    end
  end

  // Lane-aligned beat
  logic [LANES-1:0][CAP_W-1:0] beat_samples;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [LANE_W:0] source;
      source = (LANE_W + 1)'(data_lane) + (LANE_W + 1)'(l);
      if (source < (LANE_W + 1)'(LANES)) begin
        beat_samples[l] = delay_line[DELAY-1][source[LANE_W-1:0]];
      end else begin
        beat_samples[l] = delay_line[DELAY-2][source[LANE_W-1:0]];
      end
    end
  end

  // Gap pointers of the next clock
  // The mark is taken and the gap levels end by the conditions that apply in
  // SEARCH and WAIT alone, so that the gap levels do not wait for the whole
  // next-state logic.
  logic               gap_take;
  logic [INDEX_W-1:0] gap_base_step;
  logic [ PRBS_W-1:0] gap_ptr_step;
  logic               gap_refs_next;
  logic [INDEX_W-1:0] gap_base_next;
  logic [ PRBS_W-1:0] gap_ptr_next;

  assign gap_take = (state == ST_SEARCH) && read_gate_reg && found;

  always_comb begin
    gap_refs_next = gap_refs;
    gap_base_next = gap_base;
    gap_ptr_next  = gap_ptr;
    if (gap_take) begin
      gap_refs_next = !found_sm2;
      gap_base_next = INDEX_W'((DELAY + 1) * LANES) - INDEX_W'(found_pos) - 1'b1;
      gap_ptr_next  = PRBS_W'((DELAY + 1) * LANES) - PRBS_W'(found_pos) - 1'b1;
    end else if (gap_refs) begin
      gap_base_next = gap_base_step;
      gap_ptr_next  = gap_ptr_step;
    end
    if (gap_refs && (!read_gate_reg || gap_base >= known_end)) begin
      gap_refs_next = 1'b0;
    end
  end

  // Gap and SM2 levels after SM1, for the eq output after next
  logic [LANES-1:0]           gap_valid;
  logic [LANES-1:0][EQ_W-1:0] gap_level;

  always_comb begin
    logic [LANES+1:0] bits;
    for (int j = 0; j < LANES + 2; j++) begin
      logic        [INDEX_W-1:0] index;
      logic signed [   PRBS_W:0] ptr;
      logic        [        4:0] sm2_index;
      index = gap_base_next + INDEX_W'(j) - INDEX_W'(2);
      ptr   = $signed({1'b0, gap_ptr_next}) + (PRBS_W + 1)'(j) - (PRBS_W + 1)'(2);
      if (ptr < 0) begin
        ptr = ptr + (PRBS_W + 1)'(ACQ_PRBS_PERIOD);
      end else if (ptr >= (PRBS_W + 1)'(ACQ_PRBS_PERIOD)) begin
        ptr = ptr - (PRBS_W + 1)'(ACQ_PRBS_PERIOD);
      end
      sm2_index = 5'(sm2_last - index);
      if (index < INDEX_W'(gap_len)) begin
        bits[j] = prbs_period[ptr[6:0]];
      end else begin
        bits[j] = set.glb.sm2[sm2_index];
      end
    end
    for (int l = 0; l < LANES; l++) begin
      gap_valid[l] = gap_refs_next && ((gap_base_next + INDEX_W'(l)) < known_end);
      gap_level[l] = bit_level[{bits[l+2], bits[l+1], bits[l]}];
    end
  end

  // Preamble pattern check for the known preamble levels
  logic [LANES-1:0][EQ_W-1:0] pre_pattern;
  logic                       pre_match;

  always_comb begin
    int misses;
    misses = 0;
    for (int l = 0; l < LANES; l++) begin
      pre_pattern[l] = pre_level[(LANE_W'(l)+LANE_W'(lock_q))%4];
      if (eq_level[l] != pre_pattern[l]) misses++;
    end
    pre_match = eq_valid && (misses <= 1);
  end

  // Tone held long enough, and a window whose oldest clock carries the tone too
  assign tone_ok = corr.valid && corr.tone && corr.whole
                   && (tone_run >= TONE_RUN_W'(TONE_HOLD - 1));

  // Sequencer
  cap_req_t req_next;
  logic     start_next;
  logic     restore_next;

  always_comb begin
    state_next   = state;
    req_next     = '0;
    start_next   = 1'b0;
    restore_next = 1'b0;
    unique case (state)
      ST_IDLE: begin
        if (gate_rise) state_next = ST_OPEN;
      end
      ST_OPEN: begin
        state_next = ST_ANSWER;
      end
      ST_ANSWER: begin
        if (cap_rsp.accept && refusal_set) begin
          req_next.close  = 1'b1;
          req_next.reason = refusal;
          state_next      = ST_IDLE;
        end else if (cap_rsp.accept) begin
          state_next = ST_TONE;
        end else begin
          state_next = ST_IDLE;
        end
      end
      ST_TONE: begin
        if (!read_gate_reg || (!tone_ok && tone_count == tone_limit)) begin
          req_next.close  = 1'b1;
          req_next.reason = END_NO_TONE;
          restore_next    = 1'b1;
          state_next      = ST_IDLE;
        end else if (tone_ok) begin
          start_next = 1'b1;
          state_next = ST_SETTLE;
        end
      end
      ST_SETTLE: begin
        if (!read_gate_reg) begin
          req_next.close  = 1'b1;
          req_next.reason = END_GATE_DROP;
          restore_next    = 1'b1;
          state_next      = ST_IDLE;
        end else if (sync_closed) begin
          req_next.close  = 1'b1;
          req_next.reason = END_SYNC_TIMEOUT;
          restore_next    = 1'b1;
          state_next      = ST_IDLE;
        end else if (lock_hit) begin
          state_next = ST_SEARCH;
        end else if (step_count >= GEAR_W'(lock_timeout)) begin
          req_next.close  = 1'b1;
          req_next.reason = END_SYNC_TIMEOUT;
          restore_next    = 1'b1;
          state_next      = ST_IDLE;
        end
      end
      ST_SEARCH: begin
        if (!read_gate_reg) begin
          req_next.close  = 1'b1;
          req_next.reason = END_GATE_DROP;
          restore_next    = 1'b1;
          state_next      = ST_IDLE;
        end else if (found) begin
          state_next = ST_WAIT;
        end else if (sync_closed) begin
          req_next.close  = 1'b1;
          req_next.reason = END_SYNC_TIMEOUT;
          restore_next    = 1'b1;
          state_next      = ST_IDLE;
        end
      end
      ST_WAIT: begin
        if (!read_gate_reg) begin
          req_next.close  = 1'b1;
          req_next.reason = END_GATE_DROP;
          state_next      = ST_IDLE;
        end else if (pos == data_clock + POS_W'(DELAY)) begin
          req_next.beat       = 1'b1;
          req_next.first      = 1'b1;
          req_next.sm2_framed = framed_sm2;
          state_next          = ST_DATA;
        end
      end
      ST_DATA: begin
        if (!read_gate_reg) begin
          req_next.close  = 1'b1;
          req_next.reason = END_GATE_DROP;
          state_next      = ST_IDLE;
        end else begin
          req_next.beat = 1'b1;
          if (beat_count == BEAT_W'(BEATS - 1)) begin
            req_next.last = 1'b1;
            state_next    = ST_IDLE;
          end
        end
      end
      default: state_next = ST_IDLE;
    endcase
    if (state_next == ST_OPEN) begin
      req_next.open = 1'b1;
    end

    // Send the reader status with the sector's beats and its close
    // The status passes the start clock's fallback through before the fallback
    // register is set, so a close in the start clock reports it as well.
    if (req_next.close || req_next.beat) begin
      req_next.rd_info = rd_info;
      req_next.no_sums = fallback || rd_info.fallback;
    end

    // Report no tone for a sector that ends before its start
    if (state inside {ST_ANSWER, ST_TONE}) begin
      req_next.rd_info.amp0     = '0;
      req_next.rd_info.amp1     = '0;
      req_next.rd_info.fallback = 1'b0;
      req_next.no_sums          = 1'b0;
    end
  end

  // Mark taken by the sequencer
  assign sync_take = (state == ST_SEARCH) && (state_next == ST_WAIT);

  // Counter, lock rotation and preamble flag of the next clock
  logic [GEAR_W-1:0] step_count_next;
  logic [       1:0] lock_q_next;
  logic              pre_refs_next;

  always_comb begin
    if (start_next) begin
      step_count_next = '0;
    end else if (step_count != '1) begin
      step_count_next = step_count + 1'b1;
    end else begin
      step_count_next = step_count;
    end
    lock_q_next = (state == ST_SETTLE && lock_hit) ? lock_rot : lock_q;
    pre_refs_next = (state == ST_SETTLE) ? lock_hit
                                         : pre_refs && pre_match && (state_next == ST_SEARCH);
  end

  // Preamble levels after the next lock rotation
  logic [LANES-1:0][EQ_W-1:0] pattern_next;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      pattern_next[l] = pre_level[(LANE_W'(l)+LANE_W'(lock_q_next))%4];
    end
  end

  // Take the gates one register after the synchronizer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_gate_reg  <= 1'b1;
      write_gate_reg <= 1'b1;
    end else begin
      read_gate_reg  <= read_gate;
      write_gate_reg <= write_gate;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      gate_q        <= 1'b1;
      refusal       <= END_OK;
      refusal_set   <= 1'b0;
      tone_count    <= '0;
      tone_run      <= '0;
      step_count    <= '0;
      pos           <= '0;
      data_clock    <= '0;
      data_lane     <= '0;
      beat_count    <= '0;
      framed_sm2    <= 1'b0;
      lock_q        <= '0;
      pre_refs      <= 1'b0;
      gap_refs      <= 1'b0;
      gap_base      <= '0;
      gap_ptr       <= '0;
      gap_base_step <= INDEX_W'(LANES);
      gap_ptr_step  <= PRBS_W'(LANES);
      cap_req       <= '0;
      cap_sample    <= '0;
      loop_ctl      <= '0;
      ref_valid     <= '0;
      ref_level     <= '0;
      preamble_q    <= 1'b0;
    end else begin
      state  <= state_next;
      gate_q <= read_gate_reg;

      // Latch the refusal reason with the rising gate
      if (state == ST_IDLE && gate_rise) begin
        refusal_set <= write_gate_reg || srv_hold || zone_busy || !set.valid;
        if (write_gate_reg) begin
          refusal <= END_ABORTED;
        end else if (zone_busy || !set.valid) begin
          refusal <= END_NO_ZONE;
        end else begin
          refusal <= END_SERVO;
        end
      end

      // Count clocks in the waiting states
      tone_count <= (state == ST_TONE) ? tone_count + 1'b1 : '0;
      if (!(corr.valid && corr.tone)) begin
        tone_run <= '0;
      end else if (tone_run != '1) begin
        tone_run <= tone_run + 1'b1;
      end
      step_count <= step_count_next;

      // Record the lock rotation, and end the preamble levels at the first clock off the pattern
      lock_q <= lock_q_next;
      pre_refs <= pre_refs_next;

      // Place the data field
      if (state == ST_SEARCH && state_next == ST_WAIT) begin
        pos        <= POS_W'(DELAY);
        data_clock <= POS_W'(data_offset >> LANE_W);
        data_lane  <= data_offset[LANE_W-1:0];
        framed_sm2 <= found_sm2;
      end else begin
        // Move the data field to where SM2 was found around its expected end
        if (state == ST_WAIT && window_done && window_found) begin
          {data_clock, data_lane} <= {data_clock, data_lane} + (POS_W + LANE_W)'(window_shift)
                                     - (POS_W + LANE_W)'(2);
        end
        pos <= (pos != '1) ? pos + 1'b1 : pos;
      end
      gap_refs <= gap_refs_next;
      gap_base <= gap_base_next;
      gap_ptr <= gap_ptr_next;

      // Step the gap pointers a clock ahead, off the path to the gap levels
      gap_base_step <= gap_base_next + INDEX_W'(LANES);
      gap_ptr_step <= mod127(INDEX_W'(gap_ptr_next) + INDEX_W'(LANES));

      // Count beats
      if (req_next.first) begin
        beat_count <= BEAT_W'(1);
      end else if (req_next.beat) begin
        beat_count <= beat_count + 1'b1;
      end

      // Capture outputs
      cap_req <= req_next;
      if (req_next.beat) begin
        cap_sample <= beat_samples;
      end

      // Loop control
      loop_ctl.gate <= state_next inside {ST_TONE, ST_SETTLE, ST_SEARCH, ST_WAIT, ST_DATA};
      loop_ctl.start <= start_next;
      loop_ctl.locked <= state_next inside {ST_SEARCH, ST_WAIT, ST_DATA};
      // Hold the data field once it starts, because pos saturates within long sectors
      loop_ctl.data_field <= (state_next inside {ST_WAIT, ST_DATA})
                             && (loop_ctl.data_field
                                 || ((state == ST_SEARCH) ? POS_W'(DELAY) : pos + 1'b1)
                                    >= ((state == ST_SEARCH) ? POS_W'(data_offset >> LANE_W)
                                                             : data_clock));
      loop_ctl.hold <= set.glb.loop_freeze;
      loop_ctl.restore <= restore_next;
      loop_ctl.tap_hold <= (state_next inside {ST_SETTLE, ST_SEARCH}) && sm1_closed;

      // Known levels for the eq output after next, one clock ahead of their use
      ref_valid <= gap_valid;
      ref_level <= gap_refs_next ? gap_level : pattern_next;
      preamble_q <= (state_next == ST_SEARCH) && pre_refs_next;
    end
  end

  // Preamble levels go on into the next output unless a mark is taken or the
  // search ends. The equalizer checks the gate and its own levels against the
  // pattern.
  assign ref_preamble = preamble_q && !found && !sync_closed;

  // Register idle from the next state and the synchronized gate
  // The gate register shows that gate one clock later, so the register equals
  // the idle state of its own clock and no input reaches the port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b0;
    end else begin
      idle <= (state_next == ST_IDLE) && !read_gate;
    end
  end

  // Inputs and bits that this unit does not read
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{set, corr, cap_rsp};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // Sector bookkeeping for the checks below
  logic            sector_open;
  logic [BEAT_W:0] beats_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_open <= 1'b0;
      beats_seen  <= '0;
    end else begin
      if (state == ST_ANSWER && cap_rsp.accept) begin
        sector_open <= 1'b1;
      end else if (cap_req.close || cap_req.last) begin
        sector_open <= 1'b0;
      end
      if (cap_req.first) begin
        beats_seen <= 1;
      end else if (cap_req.beat) begin
        beats_seen <= beats_seen + 1'b1;
      end
    end
  end

  a_open_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    cap_req.open |=> (cap_rsp.accept != cap_rsp.refuse))
  else $error("open not answered by exactly one of accept and refuse");

  a_answer_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(cap_rsp.accept && cap_rsp.refuse))
  else $error("accept and refuse together");

  a_req_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cap_req.open, cap_req.close, cap_req.beat}
  ))
  else $error("open, close and beat together");

  a_first_is_beat :
  assert property (@(posedge clk) disable iff (!rst_n) (cap_req.first || cap_req.last) |-> cap_req.beat)
  else $error("first or last without a beat");

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cap_req.close || cap_req.last) |-> (sector_open || $past(
      state == ST_ANSWER
  )))
  else $error("sector ended twice");

  a_beats_in_sector :
  assert property (@(posedge clk) disable iff (!rst_n) cap_req.beat |-> sector_open)
  else $error("beat outside an accepted sector");

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    cap_req.last |-> (beats_seen == (BEAT_W + 1)'(BEATS - 1)))
  else $error("wrong number of beats");

  a_start_with_gate :
  assert property (@(posedge clk) disable iff (!rst_n) loop_ctl.start |-> loop_ctl.gate)
  else $error("start without gate");

  a_beat_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == ST_WAIT) |-> (pos <= data_clock + POS_W'(DELAY)))
  else $error("first beat clock passed in WAIT");

  a_idle_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> (state == ST_IDLE) && !read_gate_reg)
  else $error("idle while the sequencer or its gate is active");

  a_idle_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n) idle == ((state == ST_IDLE) && !read_gate_reg))
  else $error("registered idle differs from the sequencer state");

  a_idle_after_gate :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (idle == ((state == ST_IDLE) && !$past(
      read_gate
  ))))
  else $error("registered idle differs from the synchronized gate of the clock before");

  a_gap_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    (gap_base_step == gap_base + INDEX_W'(LANES))
    && (gap_ptr_step == mod127(
      INDEX_W'(gap_ptr) + INDEX_W'(LANES)
  )))
  else $error("stepped gap pointers differ");

  a_gap_take :
  assert property (@(posedge clk) disable iff (!rst_n) gap_take == sync_take)
  else $error("gap levels taken apart from the mark");

  a_gap_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) gap_refs |-> (state == ST_WAIT))
  else $error("gap levels outside WAIT");

  a_preamble_pattern :
  assert property (@(posedge clk) disable iff (!rst_n) ref_preamble |-> (ref_level == pre_pattern))
  else $error("preamble levels differ from the locked pattern");

  a_timeout_clock :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == ST_SEARCH && read_gate_reg && !found && sync_closed)
    |=> (cap_req.close && cap_req.reason == END_SYNC_TIMEOUT))
  else $error("no timeout after SM2's window closed");

  a_timeout_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cap_req.close && cap_req.reason == END_SYNC_TIMEOUT && !$past(
      state == ST_ANSWER
  )) |-> $past(
      sync_closed || (state == ST_SETTLE && step_count >= GEAR_W'(lock_timeout))
  ))
  else $error("sync timeout before SM2's window closed");

  a_tap_hold_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_ctl.tap_hold |-> ((state inside {ST_SETTLE, ST_SEARCH}) && $past(
      sm1_closed
  )))
  else $error("tap hold outside the search after a missed SM1");

  a_servo_no_sector :
  assert property (@(posedge clk) disable iff (!rst_n) (state == ST_IDLE && gate_rise && srv_hold)
    |=> refusal_set && (refusal inside {END_ABORTED, END_NO_ZONE, END_SERVO}))
  else $error("read gate taken in a servo wedge");

  a_servo_loops_idle :
  assert property (@(posedge clk) disable iff (!rst_n) srv_hold |-> !loop_ctl.gate)
  else $error("loops running in a servo wedge");

  a_status_with_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cap_req.close || cap_req.beat) |-> (cap_req.rd_info == '0) && !cap_req.no_sums)
  else $error("reader status outside a close or a beat");

  a_no_sums_in_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cap_req.beat || cap_req.close) |-> (cap_req.no_sums == cap_req.rd_info.fallback))
  else $error("fallback flags differ in a data field");

  a_restore_with_close :
  assert property (@(posedge clk) disable iff (!rst_n) loop_ctl.restore |-> cap_req.close)
  else $error("restore without close");
`endif

endmodule
// verilator lint_on SYNCASYNCNET
