// Record reader, descrambler and CRC check

module dsg_fmt_chan
  import dsg_pkg::*;
#(
    parameter int unsigned INFO_W = $bits(dsg_rd_info_t),
    parameter int unsigned FIFO_W = AXIS_W + 1 + INFO_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         xing_ready,
    input  logic                         rec_valid,
    input  dsg_rec_t                     rec,
    output logic                         rec_ready,
    output dsg_res_rd_t                  res_rd,
    input  logic        [RES_WORD_W-1:0] res_data,
    output logic                         fifo_valid,
    input  logic                         fifo_ready,
    output logic        [    FIFO_W-1:0] fifo_data
);

  localparam int unsigned WORDS_PER_RES = RES_WORD_W / AXIS_W;
  localparam int unsigned SUB_W = $clog2(WORDS_PER_RES);
  localparam int unsigned WORD_IDX_W = $clog2(HOST_WORDS + 1) + 1;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned HELD_W = 3;
  localparam logic [15:0] LFSR_SEED = 16'hACE1;
  localparam logic [31:0] CRC_POLY = 32'hEDB88320;

  typedef enum logic [1:0] {
    FMT_IDLE   = 2'd0,
    FMT_DATA   = 2'd1,
    FMT_STATUS = 2'd2
  } fmt_state_e;

  // Key bits of 32 scrambler steps
  function automatic logic [AXIS_W-1:0] scramble_key(input logic [15:0] seed);
    logic [15:0] state;
    logic [AXIS_W-1:0] key;
    state = seed;
    for (int b = 0; b < AXIS_W; b++) begin
      key[b] = state[0];
      state  = {state[0] ^ state[2] ^ state[3] ^ state[5], state[15:1]};
    end
    return key;
  endfunction

  function automatic logic [15:0] scramble_advance(input logic [15:0] seed);
    logic [15:0] state;
    state = seed;
    for (int b = 0; b < AXIS_W; b++) begin
      state = {state[0] ^ state[2] ^ state[3] ^ state[5], state[15:1]};
    end
    return state;
  endfunction

  // Reflected CRC-32 over one word, bit 0 first
  function automatic logic [31:0] crc_word(input logic [31:0] crc, input logic [AXIS_W-1:0] data);
    logic [31:0] next;
    next = crc ^ data;
    for (int b = 0; b < AXIS_W; b++) begin
      next = next[0] ? ((next >> 1) ^ CRC_POLY) : (next >> 1);
    end
    return next;
  endfunction

  fmt_state_e                                     state;
  dsg_rec_t                                       cur;
  logic        [            15:0]                 lfsr;
  logic        [            31:0]                 crc;
  logic                                           crc_ok;
  logic        [  WORD_IDX_W-1:0]                 word_idx;
  logic        [    RES_ADDR_W:0]                 rd_addr;
  logic        [READ_LATENCY-1:0]                 rd_inflight;
  logic        [             1:0][RES_WORD_W-1:0] buffer;
  logic        [             1:0]                 buf_full;
  logic                                           buf_head;
  logic                                           buf_tail;
  logic        [       SUB_W-1:0]                 sub;

  logic                                           have_word;
  logic        [      AXIS_W-1:0]                 plain;
  logic                                           crc_word_now;
  logic                                           word_step;
  logic                                           pop;
  logic                                           issue;
  logic        [      HELD_W-1:0]                 held;
  logic                                           take;
  dsg_status_t                                    status;

  assign have_word = buf_full[buf_head];
  assign plain = buffer[buf_head][sub*AXIS_W+:AXIS_W] ^ scramble_key(lfsr);
  assign crc_word_now = word_idx == WORD_IDX_W'(HOST_WORDS);

  // Push data words, then the status word
  always_comb begin
    status = '0;
    status.seq = cur.seq[STAT_SEQ_W-1:0];
    status.zone_id = cur.zone_id;
    status.global_iters = cur.global_iters;
    status.local_iters = cur.local_iters;
    status.reason = cur.reason;
    status.has_data = cur.has_data;
    status.crc_ok = cur.has_data && crc_ok;
    status.converged = cur.converged;
    status.partial = cur.partial;
    status.sm2_framed = cur.sm2_framed;
    status.sums_applied = cur.sums_applied;
    status.error = !(cur.has_data && crc_ok && cur.converged);
    fifo_valid = 1'b0;
    fifo_data = '0;
    if (state == FMT_DATA && have_word && !crc_word_now) begin
      fifo_valid = xing_ready;
      fifo_data  = {INFO_W'(0), 1'b0, plain};
    end else if (state == FMT_STATUS) begin
      fifo_valid = xing_ready;
      fifo_data  = {INFO_W'(cur.rd_info), 1'b1, status};
    end
  end

  assign word_step = (state == FMT_DATA) && have_word &&
      (crc_word_now || (fifo_valid && fifo_ready));
  assign pop = word_step && (sub == SUB_W'(WORDS_PER_RES - 1));

  // Count full words and reads in flight, so that a read has a place when it arrives
  assign held = HELD_W'(buf_full[0]) + HELD_W'(buf_full[1]) + HELD_W'(rd_inflight[0]) +
      HELD_W'(rd_inflight[1]);
  assign issue = (state == FMT_DATA) && (rd_addr < (RES_ADDR_W + 1)'(RES_WORDS)) &&
      (held < HELD_W'(2));

  // Offer to take from registers alone, so that rec_valid reaches no output
  assign rec_ready = (state == FMT_IDLE) && xing_ready;
  assign take = rec_ready && rec_valid;

  always_comb begin
    res_rd = '0;
    res_rd.valid = issue;
    res_rd.entry = cur.entry;
    res_rd.addr = rd_addr[RES_ADDR_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= FMT_IDLE;
      cur <= '0;
      lfsr <= LFSR_SEED;
      crc <= '1;
      crc_ok <= 1'b0;
      word_idx <= '0;
      rd_addr <= '0;
      rd_inflight <= '0;
      buf_full <= '0;
      buf_head <= 1'b0;
      buf_tail <= 1'b0;
      sub <= '0;
    end else begin
      rd_inflight <= {rd_inflight[0], issue};

      // Take the oldest record
      if (take) begin
        cur <= rec;
        lfsr <= LFSR_SEED;
        crc <= '1;
        crc_ok <= 1'b0;
        word_idx <= '0;
        rd_addr <= '0;
        sub <= '0;
        state <= rec.has_data ? FMT_DATA : FMT_STATUS;
      end

      // Read the entry ahead of the words
      if (issue) begin
        rd_addr <= rd_addr + (RES_ADDR_W + 1)'(1);
      end
      if (rd_inflight[READ_LATENCY-1]) begin
        buf_full[buf_tail] <= 1'b1;
        buf_tail <= ~buf_tail;
      end

      // Descramble and check one word
      if (word_step) begin
        sub <= sub + SUB_W'(1);
        word_idx <= word_idx + WORD_IDX_W'(1);
        lfsr <= scramble_advance(lfsr);
        if (crc_word_now) begin
          crc_ok <= plain == ~crc;
          state  <= FMT_STATUS;
        end else begin
          crc <= crc_word(crc, plain);
        end
      end
      if (pop) begin
        buf_full[buf_head] <= 1'b0;
        buf_head <= ~buf_head;
      end

      // Status word ends the record
      if (state == FMT_STATUS && fifo_valid && fifo_ready) begin
        state <= FMT_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_inflight[READ_LATENCY-1]) begin
      buffer[buf_tail] <= res_data;
    end
  end

`ifndef SYNTHESIS
  take_starts_record :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !rec_ready);

  buffer_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_inflight[READ_LATENCY-1] |-> !buf_full[buf_tail]);

  words_never_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == FMT_DATA) && (word_idx != '0) |-> have_word);

  data_only_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n) res_rd.valid |-> cur.has_data);

  fifo_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_valid && !fifo_ready && xing_ready |=> fifo_valid && $stable(
      fifo_data
  ) || !xing_ready);
`endif

endmodule
