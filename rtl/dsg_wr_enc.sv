// Write-path scrambler and encoder

module dsg_wr_enc
  import dsg_pkg::*;
  import dsg_code_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic              abandon,
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [  AXIS_W:0] in_data,
    output logic              word_valid,
    input  logic              word_ready,
    output logic [AXIS_W-1:0] word_data,
    output logic              short_sector,
    output logic              bad_last
);

  localparam int unsigned INFO_WORDS = INFO_BITS / AXIS_W;
  localparam int unsigned CODE_WORDS = CODE_BITS / AXIS_W;
  localparam int unsigned COL_WORDS = CIRC / AXIS_W;
  localparam int unsigned BUF_DEPTH = 16;
  localparam int unsigned BUF_IDX_W = $clog2(BUF_DEPTH);
  localparam int unsigned WORD_IDX_W = $clog2(CODE_WORDS + 1);
  localparam int unsigned COL_W = $clog2(INFO_COLS);
  localparam int unsigned ROW_IDX_W = $clog2(BLOCK_ROWS);
  localparam int unsigned SHIFT_IDX_W = $clog2(CIRC);
  localparam int unsigned HALF_ROWS = BLOCK_ROWS / 2;
  localparam int unsigned PAR_STEP_W = $clog2(BLOCK_ROWS + 1);
  localparam int unsigned DISCARD_W = 4;
  localparam logic [31:0] CRC_POLY = 32'hEDB88320;
  localparam logic [15:0] LFSR_SEED = 16'hACE1;

  typedef logic [CIRC-1:0] column_t;
  // Rotate a column: bit i of the result is bit (i + shift) mod 256
  function automatic column_t rotate(input column_t value, input logic [SHIFT_IDX_W-1:0] shift);
    column_t result;
    result = value;
    for (int stage = 0; stage < int'(SHIFT_IDX_W); stage++) begin
      if (shift[stage]) begin
        result = (result >> (1 << stage)) | (result << (CIRC - (1 << stage)));
      end
    end
    return result;
  endfunction

  // Advance the CRC over one word, bit 0 first
  function automatic logic [31:0] crc_word(input logic [31:0] crc, input logic [31:0] data);
    logic [31:0] value;
    value = crc;
    for (int b = 0; b < 32; b++) begin
      value = (value[0] ^ data[b]) ? ((value >> 1) ^ CRC_POLY) : (value >> 1);
    end
    return value;
  endfunction

  // Scramble one word and return the advanced LFSR above it
  function automatic logic [47:0] scramble_word(input logic [15:0] lfsr, input logic [31:0] data);
    logic [15:0] state;
    logic [31:0] out;
    logic        feedback;
    state = lfsr;
    for (int b = 0; b < 32; b++) begin
      out[b]   = data[b] ^ state[0];
      feedback = state[0] ^ state[2] ^ state[3] ^ state[5];
      state    = {feedback, state[15:1]};
    end
    return {state, out};
  endfunction

  // Intake state
  logic                                 active;
  logic    [ DISCARD_W-1:0]             discard_count;
  logic                                 discarding;
  logic                                 discard_add;
  logic                                 discard_done;
  logic                                 words_closed;
  logic                                 take_last;
  logic                                 take_final;
  logic    [WORD_IDX_W-1:0]             in_count;
  logic                                 crc_pending;
  logic    [          31:0]             crc;
  logic    [          15:0]             lfsr;

  // Word buffer toward the port
  logic    [    AXIS_W-1:0]             buffer        [ BUF_DEPTH];
  logic    [ BUF_IDX_W-1:0]             buf_head;
  logic    [ BUF_IDX_W-1:0]             buf_tail;
  logic    [   BUF_IDX_W:0]             buf_count;
  logic                                 buf_push;
  logic                                 buf_pop;
  logic    [    AXIS_W-1:0]             push_word;

  // Column assembly and accumulation
  logic    [ COL_WORDS-1:0][AXIS_W-1:0] col_reg;
  logic                                 col_ready;
  logic    [     COL_W-1:0]             col_index;
  logic    [       COL_W:0]             cols_done;
  column_t                              col_hold;
  logic    [     COL_W-1:0]             hold_index;
  logic                                 row_busy;
  logic    [ ROW_IDX_W-2:0]             row_step;
  logic                                 rot_valid;
  logic    [ ROW_IDX_W-2:0]             rot_step;
  logic                                 rot_last;
  column_t                              rot_low;
  column_t                              rot_high;
  logic                                 use_low;
  logic                                 use_high;
  int                                   shift_low;
  int                                   shift_high;
  column_t                              accum         [BLOCK_ROWS];
  column_t                              parity_first;
  logic    [PAR_STEP_W-1:0]             par_step;
  logic                                 parity_ready;

  // Port side
  logic    [WORD_IDX_W-1:0]             out_count;
  logic    [           6:0]             par_word;
  logic    [           3:0]             par_col;
  logic    [           2:0]             par_part;
  column_t                              par_column;

  logic                                 pop_word;
  logic    [    AXIS_W-1:0]             host_word;
  logic                                 host_last;
  logic    [          47:0]             scrambled;
  logic    [          31:0]             crc_next;

  assign host_word = in_data[AXIS_W-1:0];
  assign host_last = in_data[AXIS_W];

  // Drop the words of older sectors first, then take this sector's words
  assign discarding = discard_count != '0;
  assign pop_word = active && !discarding && !crc_pending && !short_sector
                  && (in_count < WORD_IDX_W'(HOST_WORDS))
                  && (buf_count < (BUF_IDX_W + 1)'(BUF_DEPTH - 1));
  assign in_ready = pop_word || discarding;

  assign crc_next = crc_word(crc, host_word);
  assign push_word = crc_pending ? ~crc : host_word;
  assign scrambled = scramble_word(lfsr, push_word);
  assign buf_push = (pop_word && in_valid) || crc_pending;

  // Queue a discard for each sector whose words stop short of its TLAST
  assign take_last = pop_word && in_valid && host_last;
  assign take_final = pop_word && in_valid && (in_count == WORD_IDX_W'(HOST_WORDS - 1));
  assign discard_add = (take_final && !host_last)
                     || (abandon && !words_closed && !take_last && !take_final);
  assign discard_done = discarding && in_valid && host_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_count <= '0;
    end else begin
      discard_count <= discard_count + DISCARD_W'(discard_add) - DISCARD_W'(discard_done);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active       <= 1'b0;
      words_closed <= 1'b0;
      in_count     <= '0;
      crc_pending  <= 1'b0;
      crc          <= '1;
      lfsr         <= LFSR_SEED;
      short_sector <= 1'b0;
      bad_last     <= 1'b0;
    end else if (start) begin
      active       <= 1'b1;
      words_closed <= 1'b0;
      in_count     <= '0;
      crc_pending  <= 1'b0;
      crc          <= '1;
      lfsr         <= LFSR_SEED;
      short_sector <= 1'b0;
      bad_last     <= 1'b0;
    end else begin
      // Scramble and count each taken word
      if (buf_push) begin
        lfsr <= scrambled[47:32];
      end
      if (pop_word && in_valid) begin
        crc      <= crc_next;
        in_count <= in_count + 1'b1;
        if (host_last || in_count == WORD_IDX_W'(HOST_WORDS - 1)) begin
          words_closed <= 1'b1;
        end
        if (host_last && in_count < WORD_IDX_W'(HOST_WORDS - 1)) begin
          short_sector <= 1'b1;
          bad_last     <= 1'b1;
          active       <= 1'b0;
        end else if (in_count == WORD_IDX_W'(HOST_WORDS - 1)) begin
          crc_pending <= 1'b1;
          if (!host_last) begin
            bad_last <= 1'b1;
          end
        end
      end
      if (crc_pending) begin
        crc_pending <= 1'b0;
        active      <= 1'b0;
        in_count    <= in_count + 1'b1;
      end

      // Give up the sector when the port stops taking it
      if (abandon) begin
        active       <= 1'b0;
        crc_pending  <= 1'b0;
        words_closed <= 1'b1;
      end
    end
  end

  // Buffer the scrambled words for the port
  always_ff @(posedge clk) begin
    if (buf_push) begin
      buffer[buf_tail] <= scrambled[31:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_head  <= '0;
      buf_tail  <= '0;
      buf_count <= '0;
    end else if (start) begin
      buf_head  <= '0;
      buf_tail  <= '0;
      buf_count <= '0;
    end else begin
      if (buf_push) begin
        buf_tail <= buf_tail + 1'b1;
      end
      if (buf_pop) begin
        buf_head <= buf_head + 1'b1;
      end
      buf_count <= buf_count + (BUF_IDX_W + 1)'(buf_push) - (BUF_IDX_W + 1)'(buf_pop);
    end
  end

  // Collect eight scrambled words into a block column
  always_ff @(posedge clk) begin
    if (buf_push) begin
      col_reg[in_count[2:0]] <= scrambled[31:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_ready <= 1'b0;
      col_index <= '0;
    end else begin
      col_ready <= buf_push && (in_count[2:0] == 3'd7);
      if (buf_push && in_count[2:0] == 3'd7) begin
        col_index <= COL_W'(in_count >> 3);
      end
    end
  end

  // Walk the column's rows two at a time, one from each half of the matrix
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_busy  <= 1'b0;
      row_step  <= '0;
      rot_valid <= 1'b0;
      rot_step  <= '0;
      rot_last  <= 1'b0;
    end else begin
      if (col_ready) begin
        row_busy <= 1'b1;
        row_step <= '0;
      end else if (row_busy) begin
        row_step <= row_step + 1'b1;
        if (row_step == (ROW_IDX_W - 1)'(HALF_ROWS - 1)) begin
          row_busy <= 1'b0;
        end
      end
      rot_valid <= row_busy;
      rot_step  <= row_step;
      rot_last  <= row_busy && (row_step == (ROW_IDX_W - 1)'(HALF_ROWS - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (col_ready) begin
      col_hold   <= col_reg;
      hold_index <= col_index;
    end
  end

  assign shift_low  = CODE_SHIFT[{1'b0, row_step}][{1'b0, hold_index}];
  assign shift_high = CODE_SHIFT[{1'b1, row_step}][{1'b0, hold_index}];

  always_ff @(posedge clk) begin
    if (row_busy) begin
      use_low  <= shift_low >= 0;
      use_high <= shift_high >= 0;
      rot_low  <= rotate(col_hold, SHIFT_IDX_W'(shift_low));
      rot_high <= rotate(col_hold, SHIFT_IDX_W'(shift_high));
    end
  end

  // Accumulate the rows, then solve the parity down the dual diagonal
  always_ff @(posedge clk) begin
    if (start) begin
      for (int row = 0; row < int'(BLOCK_ROWS); row++) begin
        accum[row] <= '0;
      end
    end else if (rot_valid) begin
      if (use_low) begin
        accum[{1'b0, rot_step}] <= accum[{1'b0, rot_step}] ^ rot_low;
      end
      if (use_high) begin
        accum[{1'b1, rot_step}] <= accum[{1'b1, rot_step}] ^ rot_high;
      end
    end else begin
      for (int row = 0; row < int'(BLOCK_ROWS - 1); row++) begin
        if (par_step == PAR_STEP_W'(row + 2)) begin
          if (row == 0) begin
            accum[row] <= accum[row] ^ rotate(parity_first, SHIFT_IDX_W'(CODE_OUTER_SHIFT));
          end else if (row == int'(CODE_MIDDLE_ROW)) begin
            accum[row] <= accum[row] ^ accum[row-1] ^ parity_first;
          end else begin
            accum[row] <= accum[row] ^ accum[row-1];
          end
        end
      end
    end
  end

  // Sum every row for the first parity column
  column_t row_sum;

  always_comb begin
    row_sum = '0;
    for (int row = 0; row < int'(BLOCK_ROWS); row++) begin
      row_sum = row_sum ^ accum[row];
    end
  end

  always_ff @(posedge clk) begin
    if (par_step == PAR_STEP_W'(1)) begin
      parity_first <= row_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cols_done    <= '0;
      par_step     <= '0;
      parity_ready <= 1'b0;
    end else if (start) begin
      cols_done    <= '0;
      par_step     <= '0;
      parity_ready <= 1'b0;
    end else begin
      if (rot_last) begin
        cols_done <= cols_done + 1'b1;
      end
      if (par_step == '0 && cols_done == (COL_W + 1)'(INFO_COLS) && !parity_ready) begin
        par_step <= PAR_STEP_W'(1);
      end else if (par_step != '0 && par_step < PAR_STEP_W'(BLOCK_ROWS)) begin
        par_step <= par_step + 1'b1;
      end else if (par_step == PAR_STEP_W'(BLOCK_ROWS)) begin
        par_step     <= '0;
        parity_ready <= 1'b1;
      end
    end
  end

  // Serve information words, then parity words
  assign par_word = 7'(out_count - WORD_IDX_W'(INFO_WORDS));
  assign par_col    = par_word[6:3];
  assign par_part   = par_word[2:0];
  assign par_column = (par_col == '0) ? parity_first : accum[par_col-1'b1];

  always_comb begin
    if (out_count < WORD_IDX_W'(INFO_WORDS)) begin
      word_valid = buf_count != '0;
      word_data  = buffer[buf_head];
    end else begin
      word_valid = parity_ready && (out_count < WORD_IDX_W'(CODE_WORDS));
      word_data  = par_column[par_part*AXIS_W+:AXIS_W];
    end
  end

  assign buf_pop = word_ready && word_valid && (out_count < WORD_IDX_W'(INFO_WORDS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count <= '0;
    end else if (start) begin
      out_count <= '0;
    end else if (word_ready && word_valid) begin
      out_count <= out_count + 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic [CIRC-1:0] last_row_check;
  assign last_row_check = accum[BLOCK_ROWS-1] ^ accum[BLOCK_ROWS-2] ^ rotate(
      parity_first, SHIFT_IDX_W'(CODE_OUTER_SHIFT)
  );

  discard_count_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n) discard_add && !discard_done |->
    discard_count != '1);

  buffer_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) buf_count <= (BUF_IDX_W + 1)'(BUF_DEPTH));

  buffer_pop_has_word :
  assert property (@(posedge clk) disable iff (!rst_n) buf_pop |-> buf_count != '0);

  ready_only_when_served :
  assert property (@(posedge clk) disable iff (!rst_n) word_ready |-> word_valid);

  last_block_row_checks :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      parity_ready
  ) |-> last_row_check == '0);
`endif

endmodule
