// Write-path sector framer and precompensation

module dsg_wr_frame
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE,
    parameter type status_t = dsg_wr_status_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  dsg_set_t                                set,
    input  logic                                    write_gate,
    input  logic                                    read_gate,
    input  logic                                    zone_busy,
    input  logic                                    srv_hold,
    output logic                                    enc_start,
    output logic                                    enc_abandon,
    input  logic                                    word_valid,
    output logic                                    word_ready,
    input  logic     [   AXIS_W-1:0]                word_data,
    input  logic                                    short_sector,
    input  logic                                    bad_last,
    output logic                                    wd_valid,
    output logic     [CFG.lanes-1:0]                wd_nrz,
    output logic     [CFG.lanes-1:0][PRECOMP_W-1:0] wd_precomp,
    output logic                                    idle,
    output logic                                    status_valid,
    output status_t                                 status
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LANE_SHIFT = $clog2(LANES);
  localparam int unsigned CHUNKS = AXIS_W / LANES;
  localparam int unsigned CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int unsigned COUNT_W = 14;
  localparam int unsigned DATA_CLOCKS = (CODE_BITS) / LANES;
  localparam int unsigned POST_CLOCKS = POST_BITS / LANES;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_SECTOR,
    WR_WAIT_LOW
  } wr_state_e;

  typedef enum logic [2:0] {
    FIELD_PREAMBLE,
    FIELD_SM1,
    FIELD_GAP,
    FIELD_SM2,
    FIELD_DATA,
    FIELD_POSTAMBLE
  } field_e;

  wr_state_e               state;
  field_e                  field;
  logic      [COUNT_W-1:0] field_clock;
  logic      [COUNT_W-1:0] field_clocks;
  logic                    write_gate_reg;
  logic                    read_gate_reg;
  logic                    gate_seen;
  logic                    gate_rise;
  logic                    last_clock;

  logic      [        5:0] mark_len;
  logic      [       31:0] mark_shift;
  logic      [        6:0] prbs;
  logic      [ AXIS_W-1:0] data_word;
  logic      [CHUNK_W-1:0] chunk;
  logic                    fetch;
  logic                    zero_fill;
  logic                    flag_underrun;

  logic      [  LANES-1:0] gen_bits;
  logic                    gen_valid;
  logic      [  LANES-1:0] cur_bits;
  logic                    cur_valid;
  logic      [        1:0] history;

  // Advance the training sequence by one clock of bits
  function automatic logic [6:0] prbs_after(input logic [6:0] value);
    logic [6:0] state_next;
    state_next = value;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      state_next = {state_next[5:0], state_next[6] ^ state_next[5]};
    end
    return state_next;
  endfunction

  // Round the mark length down to whole bytes
  assign mark_len  = {set.glb.sm_len[5:3], 3'b000};

  assign gate_rise = write_gate_reg && !gate_seen;

  // Field lengths in clocks
  always_comb begin
    unique case (field)
      FIELD_PREAMBLE: field_clocks = COUNT_W'(set.zone.preamble_len >> LANE_SHIFT);
      FIELD_SM1:      field_clocks = COUNT_W'(mark_len >> LANE_SHIFT);
      FIELD_GAP:      field_clocks = COUNT_W'(set.zone.gap_len >> LANE_SHIFT);
      FIELD_SM2:      field_clocks = COUNT_W'(mark_len >> LANE_SHIFT);
      FIELD_DATA:     field_clocks = COUNT_W'(DATA_CLOCKS);
      default:        field_clocks = COUNT_W'(POST_CLOCKS);
    endcase
  end

  assign last_clock = (field_clock == field_clocks - 1'b1);

  // Take the gates one register after the synchronizer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_gate_reg <= 1'b1;
      read_gate_reg  <= 1'b1;
    end else begin
      write_gate_reg <= write_gate;
      read_gate_reg  <= read_gate;
    end
  end

  // Sequence one sector per rising gate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= WR_IDLE;
      gate_seen   <= 1'b1;
      field       <= FIELD_PREAMBLE;
      field_clock <= '0;
    end else begin
      gate_seen <= write_gate_reg;
      unique case (state)
        WR_IDLE: begin
          if (gate_rise) begin
            state <= (set.valid && !zone_busy && !read_gate_reg && !srv_hold) ? WR_SECTOR : WR_WAIT_LOW;
            field <= FIELD_PREAMBLE;
            field_clock <= '0;
          end
        end
        WR_SECTOR: begin
          if (!write_gate_reg) begin
            state <= WR_IDLE;
          end else if (last_clock) begin
            field_clock <= '0;
            if (field == FIELD_POSTAMBLE) begin
              state <= WR_WAIT_LOW;
            end else begin
              field <= field_e'(field + 1'b1);
            end
          end else begin
            field_clock <= field_clock + 1'b1;
          end
        end
        default: begin
          if (!write_gate_reg) begin
            state <= WR_IDLE;
          end
        end
      endcase
    end
  end

  assign enc_start = (state == WR_IDLE) && gate_rise && set.valid && !zone_busy && !read_gate_reg &&
      !srv_hold;

  // Register idle from the next state and the synchronized gate
  // The gate register shows that gate one clock later, so the register equals
  // the idle state of its own clock and no input reaches the port.
  logic idle_next;

  assign idle_next = ((state == WR_IDLE) ? !gate_rise : !write_gate_reg) && !write_gate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b0;
    end else begin
      idle <= idle_next;
    end
  end

  // Fetch the next data word one clock before it is written
  assign fetch = (state == WR_SECTOR) && write_gate_reg
               && (((field == FIELD_SM2) && last_clock)
                   || ((field == FIELD_DATA) && (chunk == CHUNK_W'(CHUNKS - 1)) && !last_clock));
  assign word_ready = fetch && !zero_fill && word_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_fill     <= 1'b0;
      flag_underrun <= 1'b0;
      chunk         <= '0;
    end else if (enc_start) begin
      zero_fill     <= 1'b0;
      flag_underrun <= 1'b0;
      chunk         <= '0;
    end else begin
      if (fetch) begin
        chunk <= '0;
        if (!zero_fill && !word_valid) begin
          zero_fill <= 1'b1;
          if (!short_sector) begin
            flag_underrun <= 1'b1;
          end
        end
      end else if (field == FIELD_DATA && state == WR_SECTOR) begin
        chunk <= chunk + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      data_word <= (zero_fill || !word_valid) ? '0 : word_data;
    end
  end

  // Give up the rest of the host sector after an underrun or a dropped gate
  assign enc_abandon = (fetch && !zero_fill && !word_valid)
                     || ((state == WR_SECTOR) && !write_gate_reg);

  // Load the sync marks and the training sequence at their fields
  always_ff @(posedge clk) begin
    if (state == WR_IDLE || (field == FIELD_GAP && last_clock)) begin
      mark_shift <= (state == WR_IDLE ? set.glb.sm1 : set.glb.sm2) << (6'd32 - mark_len);
    end else if (field == FIELD_SM1 || field == FIELD_SM2) begin
      mark_shift <= mark_shift << LANES;
    end
  end

  always_ff @(posedge clk) begin
    if (state == WR_IDLE || field != FIELD_GAP) begin
      prbs <= 7'h7F;
    end else begin
      prbs <= prbs_after(prbs);
    end
  end

  // Generate this clock's bits
  always_comb begin
    logic [6:0] gap_state;
    gap_state = prbs;
    gen_bits  = '0;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      unique case (field)
        FIELD_PREAMBLE, FIELD_POSTAMBLE: gen_bits[lane] = (lane % 4) < 2;
        FIELD_SM1, FIELD_SM2:            gen_bits[lane] = mark_shift[31-lane];
        FIELD_GAP: begin
          gen_bits[lane] = gap_state[6] ^ gap_state[5];
          gap_state      = {gap_state[5:0], gap_state[6] ^ gap_state[5]};
        end
        default:                         gen_bits[lane] = data_word[chunk*LANES+lane];
      endcase
    end
    if (zero_fill && (field == FIELD_DATA || field == FIELD_POSTAMBLE)) begin
      gen_bits = '0;
    end
  end

  assign gen_valid = (state == WR_SECTOR) && write_gate_reg;

  // Register the bits, then add precompensation from the neighbours
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur_bits  <= '0;
      history   <= '0;
    end else begin
      cur_valid <= gen_valid;
      cur_bits  <= gen_valid ? gen_bits : '0;
      history   <= cur_valid ? {cur_bits[LANES-2], cur_bits[LANES-1]} : 2'b00;
    end
  end

  logic [LANES+2:0] stream;
  assign stream = {(gen_valid ? gen_bits[0] : 1'b0), cur_bits, history[0], history[1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_valid   <= 1'b0;
      wd_nrz     <= '0;
      wd_precomp <= '0;
    end else begin
      wd_valid <= cur_valid;
      wd_nrz   <= cur_bits;
      for (int lane = 0; lane < int'(LANES); lane++) begin
        wd_precomp[lane] <= set.zone.precomp[{
          stream[lane+3]^stream[lane+2], stream[lane+2]^stream[lane+1], stream[lane+1]^stream[lane]
        }];
      end
    end
  end

  // Report how each sector ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_valid <= 1'b0;
      status       <= '0;
    end else begin
      status_valid <= 1'b0;
      if (state == WR_IDLE && gate_rise && !enc_start) begin
        status_valid <= 1'b1;
        status <= '{
            done: 1'b0,
            underrun: 1'b0,
            gate_drop: 1'b0,
            bad_last: 1'b0,
            refused: 1'b1
        };
      end else if (state == WR_SECTOR && (!write_gate_reg || (field == FIELD_POSTAMBLE && last_clock)))
      begin
        status_valid <= 1'b1;
        status <= '{
            done: 1'b1,
            underrun: flag_underrun,
            gate_drop: !write_gate_reg,
            bad_last: bad_last,
            refused: 1'b0
        };
      end
    end
  end

`ifndef SYNTHESIS
  fields_whole_clocks :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_start |-> (set.zone.preamble_len[LANE_SHIFT-1:0] == '0)
                  && (set.zone.gap_len[LANE_SHIFT-1:0] == '0));

  fetch_only_in_sector :
  assert property (@(posedge clk) disable iff (!rst_n) word_ready |-> state == WR_SECTOR);

  idle_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> (state == WR_IDLE) && !write_gate_reg);

  idle_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n) idle == ((state == WR_IDLE) && !write_gate_reg));

  idle_after_gate :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (idle == ((state == WR_IDLE) && !$past(
      write_gate
  ))));

  servo_refuses_sector :
  assert property (@(posedge clk) disable iff (!rst_n) srv_hold |-> !enc_start && !word_ready);

  valid_follows_sector :
  assert property (@(posedge clk) disable iff (!rst_n) wd_valid |-> $past(cur_valid));
`endif

endmodule
