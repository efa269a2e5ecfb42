// Servo registers

// Assertions are disabled by the reset, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_regs_srv
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
  import dsg_srv_table_pkg::*;
#(
    parameter type fmt_t = dsg_srv_pkg::dsg_srv_fmt_t,
    parameter type result_t = dsg_srv_pkg::dsg_srv_result_t
) (
    input  logic                     host_clk,
    input  logic                     host_rst_n,
    input  logic                     psel,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                     penable,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    [APB_ADDR_W-1:0] paddr,
    input  logic    [          31:0] pwdata,
    input  logic    [           3:0] pstrb,
    input  logic                     reg_write,
    output logic                     mapped,
    output logic                     refused,
    output logic    [          31:0] rdata,
    input  logic    [ZONE_IDX_W-1:0] step_zone,
    output fmt_t                     fmt,
    output logic    [SRV_STEP_W-1:0] step,
    input  logic                     res_event,
    input  result_t                  res_data,
    output logic                     srv_valid,
    output result_t                  srv_result
);
  // verilator lint_on SYNCASYNCNET

  // Register addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_PRE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_SAM = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_FIELDS = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_BURST = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PHASE = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_GAIN = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_WEAK = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_SAM_POS = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_WEDGE = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_BURST_A = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_BURST_B = 12'h094;
  localparam logic [APB_ADDR_W-1:0] ADDR_BURST_C = 12'h098;
  localparam logic [APB_ADDR_W-1:0] ADDR_BURST_D = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] ADDR_AMP = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT = 12'h0A4;

  // Tables at 0x100 (template) and 0x180 (steps), one word per entry
  localparam int unsigned TABLE_IDX_W = 5;
  localparam int unsigned PAGE_W = APB_ADDR_W - TABLE_IDX_W - 2;
  localparam logic [PAGE_W-1:0] PAGE_TEMPLATE = 5'b00010;
  localparam logic [PAGE_W-1:0] PAGE_STEP = 5'b00011;

  // Field ranges of the format registers
  localparam logic [8:0] PRE_LEN_MIN = 9'd32;
  localparam logic [8:0] PRE_LEN_MAX = 9'd256;
  localparam logic [5:0] SETTLE_MIN = 6'd12;
  localparam logic [6:0] DFT_LEN_MIN = 7'd8;
  localparam logic [6:0] DFT_LEN_MAX = 7'd64;
  localparam logic [4:0] SAM_LEN_MIN = 5'd8;
  localparam logic [4:0] SAM_LEN_MAX = 5'd16;
  localparam logic [4:0] TRACK_BITS_MIN = 5'd1;
  localparam logic [4:0] TRACK_BITS_MAX = 5'd24;
  localparam logic [3:0] WEDGE_BITS_MAX = 4'd12;
  localparam logic [6:0] BURST_LEN_MIN = 7'd16;
  localparam logic [6:0] BURST_LEN_MAX = 7'd64;
  localparam logic [2:0] BURST_EDGE_MIN = 3'd1;

  // Check a SAM length against the window and tolerance
  function automatic logic sam_allowed(input logic [4:0] len, input logic [3:0] window,
                                       input logic [1:0] tol);
    logic [2:0] periods;
    logic [5:0] needed;
    periods = 3'((5'(window) + 5'd2) >> 2);
    needed  = (6'(periods) << 1) + (6'(tol) << 1) + 6'd1;
    return 6'(len) >= needed;
  endfunction

  // Merge written bytes into an old value
  function automatic logic [31:0] merge_bytes(input logic [31:0] old, input logic [31:0] data,
                                              input logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  // Register words of the format
  fmt_t                             fmt_q;
  logic [ZONES-1:0][SRV_STEP_W-1:0] step_q;
  logic [     31:0]                 pre_word;
  logic [     31:0]                 sam_word;
  logic [     31:0]                 fields_word;
  logic [     31:0]                 burst_word;
  logic [     31:0]                 phase_word;
  logic [     31:0]                 gain_word;
  logic [     31:0]                 weak_word;
  logic [     31:0]                 result_count;

  assign pre_word = {1'b0, fmt_q.dft_len, 2'b00, fmt_q.settle, 7'd0, fmt_q.pre_len};
  assign sam_word = {2'b00, fmt_q.sam_tol, fmt_q.sam_window, 3'd0, fmt_q.sam_len, fmt_q.sam};
  assign fields_word = {20'd0, fmt_q.wedge_bits, 3'd0, fmt_q.track_bits};
  assign burst_word = {13'd0, fmt_q.burst_edge, 3'd0, fmt_q.burst_gap, 1'b0, fmt_q.burst_len};
  assign phase_word = {16'd0, fmt_q.phase_ofs};
  assign gain_word = {24'd0, fmt_q.gain};
  assign weak_word = {20'd0, fmt_q.weak_frac};

  // Writable registers, one bit each
  typedef struct packed {
    logic pre;
    logic sam;
    logic fields;
    logic burst;
    logic phase;
    logic gain;
    logic weak_frac;
    logic template_entry;
    logic step_entry;
  } reg_sel_t;

  // Decode the address
  logic                       is_template;
  logic                       is_step;
  logic     [TABLE_IDX_W-1:0] entry;
  reg_sel_t                   sel;
  logic     [           31:0] stored_word;
  logic                       result_mapped;
  logic     [           31:0] result_word;

  assign is_template = (paddr[APB_ADDR_W-1-:PAGE_W] == PAGE_TEMPLATE) && (paddr[1:0] == 2'b00);
  assign is_step = (paddr[APB_ADDR_W-1-:PAGE_W] == PAGE_STEP) && (paddr[1:0] == 2'b00);
  assign entry = paddr[2+:TABLE_IDX_W];

  always_comb begin
    sel = '0;
    stored_word = '0;
    case (paddr)
      ADDR_PRE: begin
        sel.pre = 1'b1;
        stored_word = pre_word;
      end
      ADDR_SAM: begin
        sel.sam = 1'b1;
        stored_word = sam_word;
      end
      ADDR_FIELDS: begin
        sel.fields  = 1'b1;
        stored_word = fields_word;
      end
      ADDR_BURST: begin
        sel.burst   = 1'b1;
        stored_word = burst_word;
      end
      ADDR_PHASE: begin
        sel.phase   = 1'b1;
        stored_word = phase_word;
      end
      ADDR_GAIN: begin
        sel.gain = 1'b1;
        stored_word = gain_word;
      end
      ADDR_WEAK: begin
        sel.weak_frac = 1'b1;
        stored_word   = weak_word;
      end
      default: begin
        if (is_template) begin
          sel.template_entry = 1'b1;
          stored_word[SRV_TEMPLATE_W-1:0] = fmt_q.template_table[entry];
        end else if (is_step) begin
          sel.step_entry = 1'b1;
          stored_word[SRV_STEP_W-1:0] = step_q[entry];
        end
      end
    endcase
  end

  always_comb begin
    result_mapped = 1'b1;
    result_word   = '0;
    case (paddr)
      ADDR_STATUS: begin
        result_word[2:0]  = srv_result.status;
        result_word[15:8] = srv_result.valid;
        result_word[16]   = srv_result.reader;
      end
      ADDR_SAM_POS: result_word[SRV_BIT_W-1:0] = srv_result.sam_pos;
      ADDR_TRACK: result_word[SRV_TRACK_MAX-1:0] = srv_result.track;
      ADDR_WEDGE: result_word[SRV_WEDGE_MAX-1:0] = srv_result.wedge;
      ADDR_BURST_A: result_word[SRV_MAG_W-1:0] = srv_result.burst[0];
      ADDR_BURST_B: result_word[SRV_MAG_W-1:0] = srv_result.burst[1];
      ADDR_BURST_C: result_word[SRV_MAG_W-1:0] = srv_result.burst[2];
      ADDR_BURST_D: result_word[SRV_MAG_W-1:0] = srv_result.burst[3];
      ADDR_AMP: result_word[SRV_MAG_W-1:0] = srv_result.amp;
      ADDR_COUNT: result_word = result_count;
      default: result_mapped = 1'b0;
    endcase
  end

  assign mapped = result_mapped || (sel != '0);
  assign rdata  = stored_word | result_word;

  // Check the written word of every checked register
  // Each register is checked from its own word, in parallel with the address decode,
  // because the decode, the read multiplexer and the checks in series miss the clock.
  // Only the checked fields of these words are read
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] pre_new;
  logic [31:0] sam_new;
  logic [31:0] fields_new;
  logic [31:0] burst_new;
  logic [31:0] step_new;
  // verilator lint_on UNUSEDSIGNAL
  logic        pre_bad;
  logic        sam_bad;
  logic        fields_bad;
  logic        burst_bad;
  logic        step_bad;

  assign pre_new = merge_bytes(pre_word, pwdata, pstrb);
  assign sam_new = merge_bytes(sam_word, pwdata, pstrb);
  assign fields_new = merge_bytes(fields_word, pwdata, pstrb);
  assign burst_new = merge_bytes(burst_word, pwdata, pstrb);
  assign step_new = merge_bytes(32'(step_q[entry]), pwdata, pstrb);

  assign pre_bad = (pre_new[8:0] < PRE_LEN_MIN) || (pre_new[8:0] > PRE_LEN_MAX) ||
      (pre_new[21:16] < SETTLE_MIN) || (pre_new[30:24] < DFT_LEN_MIN) ||
      (pre_new[30:24] > DFT_LEN_MAX) || (pre_new[25:24] != 2'b00);
  assign sam_bad = (sam_new[20:16] < SAM_LEN_MIN) || (sam_new[20:16] > SAM_LEN_MAX) || !sam_allowed(
      sam_new[20:16], sam_new[27:24], sam_new[29:28]
  );
  assign fields_bad = (fields_new[4:0] < TRACK_BITS_MIN) || (fields_new[4:0] > TRACK_BITS_MAX) ||
      (fields_new[11:8] > WEDGE_BITS_MAX);
  assign burst_bad = (burst_new[6:0] < BURST_LEN_MIN) || (burst_new[6:0] > BURST_LEN_MAX) ||
      (burst_new[18:16] < BURST_EDGE_MIN);
  assign step_bad = (step_new[SRV_STEP_W-1:0] < SRV_STEP_MIN) ||
      (step_new[SRV_STEP_W-1:0] > SRV_STEP_MAX);

  assign refused = (sel.pre && pre_bad) || (sel.sam && sam_bad) || (sel.fields && fields_bad) ||
      (sel.burst && burst_bad) || (sel.step_entry && step_bad);

  // Hold the decode, the stored word and the refusal in every clock of a transfer
  // The access phase then only merges the written bytes, because the address
  // decode and the read multiplexer do not fit ahead of the write enables.
  reg_sel_t                   sel_q;
  logic     [TABLE_IDX_W-1:0] entry_q;
  logic     [           31:0] word_q;
  logic                       refused_q;

  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      sel_q     <= '0;
      entry_q   <= '0;
      word_q    <= '0;
      refused_q <= 1'b0;
    end else if (psel) begin
      sel_q     <= sel;
      entry_q   <= entry;
      word_q    <= stored_word;
      refused_q <= refused;
    end
  end

  // Merge the written bytes into the held word
  logic [31:0] new_word;

  assign new_word = merge_bytes(word_q, pwdata, pstrb);

  // Bits outside every field are not stored
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{new_word[31], new_word[23:22]};
  // verilator lint_on UNUSEDSIGNAL

  // Write the format, the template and the steps
  logic write_ok;

  assign write_ok = reg_write && !refused_q;

  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      fmt_q.pre_len    <= SRV_PRE_LEN_RESET;
      fmt_q.settle     <= SRV_SETTLE_RESET;
      fmt_q.dft_len    <= SRV_DFT_LEN_RESET;
      fmt_q.sam        <= SRV_SAM_RESET;
      fmt_q.sam_len    <= SRV_SAM_LEN_RESET;
      fmt_q.sam_window <= SRV_SAM_WINDOW_RESET;
      fmt_q.sam_tol    <= SRV_SAM_TOL_RESET;
      fmt_q.weak_frac  <= SRV_WEAK_RESET;
      fmt_q.track_bits <= SRV_TRACK_BITS_RESET;
      fmt_q.wedge_bits <= SRV_WEDGE_BITS_RESET;
      fmt_q.burst_len  <= SRV_BURST_LEN_RESET;
      fmt_q.burst_gap  <= SRV_BURST_GAP_RESET;
      fmt_q.burst_edge <= SRV_BURST_EDGE_RESET;
      fmt_q.phase_ofs  <= '0;
      fmt_q.gain       <= SRV_GAIN_RESET;
      for (int t = 0; t < SRV_TEMPLATE_LEN; t++) begin
        fmt_q.template_table[t] <= SRV_TEMPLATE_DEFAULT[t];
      end
      for (int z = 0; z < ZONES; z++) begin
        step_q[z] <= SRV_STEP_RESET;
      end
    end else if (write_ok) begin
      if (sel_q.pre) begin
        fmt_q.pre_len <= new_word[8:0];
        fmt_q.settle  <= new_word[21:16];
        fmt_q.dft_len <= new_word[30:24];
      end
      if (sel_q.sam) begin
        fmt_q.sam        <= new_word[15:0];
        fmt_q.sam_len    <= new_word[20:16];
        fmt_q.sam_window <= new_word[27:24];
        fmt_q.sam_tol    <= new_word[29:28];
      end
      if (sel_q.fields) begin
        fmt_q.track_bits <= new_word[4:0];
        fmt_q.wedge_bits <= new_word[11:8];
      end
      if (sel_q.burst) begin
        fmt_q.burst_len  <= new_word[6:0];
        fmt_q.burst_gap  <= new_word[12:8];
        fmt_q.burst_edge <= new_word[18:16];
      end
      if (sel_q.phase) begin
        fmt_q.phase_ofs <= new_word[15:0];
      end
      if (sel_q.gain) begin
        fmt_q.gain <= new_word[7:0];
      end
      if (sel_q.weak_frac) begin
        fmt_q.weak_frac <= new_word[SRV_WEAK_W-1:0];
      end
      if (sel_q.template_entry) begin
        fmt_q.template_table[entry_q] <= new_word[SRV_TEMPLATE_W-1:0];
      end
      if (sel_q.step_entry) begin
        step_q[entry_q] <= new_word[SRV_STEP_W-1:0];
      end
    end
  end

  assign fmt  = fmt_q;
  assign step = step_q[step_zone];

  // Present each result for one clock and keep it until the next
  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      srv_valid    <= 1'b0;
      srv_result   <= '0;
      result_count <= '0;
    end else begin
      srv_valid <= res_event;
      if (res_event) begin
        srv_result   <= res_data;
        result_count <= result_count + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  step_in_range :
  assert property (@(posedge host_clk) disable iff (!host_rst_n)
    (step >= SRV_STEP_MIN) && (step <= SRV_STEP_MAX));

  result_stable :
  assert property (@(posedge host_clk) disable iff (!host_rst_n) !srv_valid |-> $stable(
      srv_result
  ));

  valid_one_clock :
  assert property (@(posedge host_clk) disable iff (!host_rst_n) srv_valid |=> !srv_valid);

  // The held word and refusal match the transfer in every access clock but the
  // first after a reset, and no write completes in that clock
  logic psel_seen;

  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      psel_seen <= 1'b0;
    end else begin
      psel_seen <= psel;
    end
  end

  held_word_current :
  assert property (@(posedge host_clk) disable iff (!host_rst_n)
    psel && penable && psel_seen |-> (word_q == stored_word) && (sel_q == sel) &&
    (entry_q == entry) && (refused_q == refused));

  write_after_held :
  assert property (@(posedge host_clk) disable iff (!host_rst_n) reg_write |-> psel_seen);

  sam_rule_kept :
  assert property (@(posedge host_clk) disable iff (!host_rst_n) sam_allowed(
      fmt_q.sam_len, fmt_q.sam_window, fmt_q.sam_tol
  ));
`endif

endmodule
