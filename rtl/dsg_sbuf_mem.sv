// Slot memories, result entries and the sample writer

module dsg_sbuf_mem
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE,
    parameter int unsigned BEATS = SLOT_BITS / CFG.lanes,
    parameter int unsigned LLR_DEPTH = BLOCK_COLS,
    parameter int unsigned RES_DEPTH = RES_WORDS,
    localparam int unsigned SLOTS = CFG.slots,
    localparam int unsigned RESULTS = CFG.results,
    localparam int unsigned LANES = CFG.lanes
) (
    input logic clk,
    input logic rst_n,

    // Capture beats and the writer's slot
    input logic                          cap_first,
    input logic                          cap_beat,
    input logic                          cap_last,
    input logic [     LANES-1:0][EQ_W:0] cap_sample,
    input logic                          wr_on,
    input logic [SLOT_IDX_W-1:0]         wr_slot,

    // Owners
    input logic [  SLOTS-1:0] smp_writer,
    input logic [  SLOTS-1:0] smp_det,
    input logic [  SLOTS-1:0] llr_det,
    input logic [  SLOTS-1:0] llr_dec,
    input logic [RESULTS-1:0] entry_dec,
    input logic [RESULTS-1:0] entry_out,

    // Unit ports
    input  dsg_smp_rd_t                  det_smp_rd,
    output logic        [SMP_WORD_W-1:0] det_smp_data,
    input  dsg_llr_rd_t                  det_ext_rd,
    output logic        [LLR_WORD_W-1:0] det_ext_data,
    input  dsg_llr_wr_t                  det_chn_wr,
    input  dsg_llr_rd_t                  dec_chn_rd,
    output logic        [LLR_WORD_W-1:0] dec_chn_data,
    input  dsg_llr_wr_t                  dec_ext_wr,
    input  dsg_res_wr_t                  dec_res_wr,
    input  dsg_res_rd_t                  res_rd,
    output logic        [RES_WORD_W-1:0] res_data,
    output logic                         smp_wr_valid
);

  localparam int unsigned SMP_DEPTH = (BEATS * LANES + SMP_PER_WORD - 1) / SMP_PER_WORD;
  localparam int unsigned BEAT_W = LANES * (EQ_W + 1);
  localparam int unsigned BEATS_PER_WORD = SMP_PER_WORD / LANES;
  localparam int unsigned BEAT_IDX_W = (BEATS_PER_WORD > 1) ? $clog2(BEATS_PER_WORD) : 1;
  localparam int unsigned SMP_RAM_ADDR_W = (SMP_DEPTH > 1) ? $clog2(SMP_DEPTH) : 1;
  localparam int unsigned LLR_RAM_ADDR_W = (LLR_DEPTH > 1) ? $clog2(LLR_DEPTH) : 1;
  localparam int unsigned RES_RAM_ADDR_W = (RES_DEPTH > 1) ? $clog2(RES_DEPTH) : 1;

  // Assemble beats into sample words
  logic [SMP_WORD_W-BEAT_W-1:0] assembly;
  logic [       BEAT_IDX_W-1:0] phase;
  logic [       SMP_ADDR_W-1:0] word_addr;
  logic                         pend;
  logic [       SMP_WORD_W-1:0] pend_word;
  logic [       SMP_ADDR_W-1:0] pend_addr;
  logic                         word_full;
  logic [       SMP_WORD_W-1:0] assembly_next;

  logic [       BEAT_IDX_W-1:0] phase_now;
  logic [       SMP_ADDR_W-1:0] addr_now;

  assign phase_now = cap_first ? '0 : phase;
  assign addr_now = cap_first ? '0 : word_addr;
  assign assembly_next = {cap_sample, assembly};
  assign word_full = cap_beat && ((phase_now == BEAT_IDX_W'(BEATS_PER_WORD - 1)) || cap_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase     <= '0;
      word_addr <= '0;
      pend      <= 1'b0;
    end else begin
      pend <= word_full;
      if (word_full) begin
        phase     <= '0;
        word_addr <= addr_now + SMP_ADDR_W'(1);
      end else if (cap_beat) begin
        phase     <= phase_now + BEAT_IDX_W'(1);
        word_addr <= addr_now;
      end
    end
  end

  // Store the finished word for the next clock
  always_ff @(posedge clk) begin
    if (cap_beat) begin
      assembly <= assembly_next[SMP_WORD_W-1:BEAT_W];
    end
    if (word_full) begin
      pend_word <= assembly_next;
      pend_addr <= addr_now;
    end
  end

  assign smp_wr_valid = pend && wr_on;

  // Register each read's source one-hot and without a reset, so that only a fast flop and the
  // select gates lie between a macro and its read port. No read data is used before a read.
  // The sample select is kept once for each quarter of the word to cut its fan-out.
  localparam int unsigned SMP_PARTS = 4;
  localparam int unsigned SMP_PART_W = SMP_WORD_W / SMP_PARTS;

  logic [SMP_PARTS-1:0][SLOTS-1:0] det_smp_pick;
  logic [SLOTS-1:0] det_ext_pick;
  logic [SLOTS-1:0] dec_chn_pick;
  logic [RESULTS-1:0] res_pick;

  always_ff @(posedge clk) begin
    if (det_smp_rd.valid) begin
      det_smp_pick <= {SMP_PARTS{SLOTS'(1) << det_smp_rd.slot}};
    end
    if (det_ext_rd.valid) begin
      det_ext_pick <= SLOTS'(1) << det_ext_rd.slot;
    end
    if (dec_chn_rd.valid) begin
      dec_chn_pick <= SLOTS'(1) << dec_chn_rd.slot;
    end
    if (res_rd.valid) begin
      res_pick <= RESULTS'(1) << res_rd.entry;
    end
  end

  logic [SLOTS-1:0][SMP_WORD_W-1:0] smp_rdata;
  logic [SLOTS-1:0][LLR_WORD_W-1:0] chn_rdata;
  logic [SLOTS-1:0][LLR_WORD_W-1:0] ext_rdata;
  logic [RESULTS-1:0][RES_WORD_W-1:0] res_rdata;

  logic [SMP_WORD_W-1:0] det_smp_word;
  logic [LLR_WORD_W-1:0] det_ext_word;
  logic [LLR_WORD_W-1:0] dec_chn_word;
  logic [RES_WORD_W-1:0] res_word;

  always_comb begin
    det_smp_word = '0;
    det_ext_word = '0;
    dec_chn_word = '0;
    for (int k = 0; k < SLOTS; k++) begin
      for (int part = 0; part < SMP_PARTS; part++) begin
        det_smp_word[part*SMP_PART_W+:SMP_PART_W] |=
            det_smp_pick[part][k] ? smp_rdata[k][part*SMP_PART_W+:SMP_PART_W] : '0;
      end
      det_ext_word |= det_ext_pick[k] ? ext_rdata[k] : '0;
      dec_chn_word |= dec_chn_pick[k] ? chn_rdata[k] : '0;
    end
    res_word = '0;
    for (int e = 0; e < RESULTS; e++) begin
      res_word |= res_pick[e] ? res_rdata[e] : '0;
    end
  end

  // Register every read port
  // Each word leaves from flops of its own, a clock after the macro read. A direct path from a
  // row select inside a RAM wrapper through the source select misses setup at the port, and the
  // clock tree reaches the extrinsic macros long before the registers that time the ports, which
  // misses hold there.
  logic det_smp_read_q;
  logic det_ext_read_q;
  logic dec_chn_read_q;
  logic res_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_smp_read_q <= 1'b0;
      det_ext_read_q <= 1'b0;
      dec_chn_read_q <= 1'b0;
      res_read_q     <= 1'b0;
    end else begin
      det_smp_read_q <= det_smp_rd.valid;
      det_ext_read_q <= det_ext_rd.valid;
      dec_chn_read_q <= dec_chn_rd.valid;
      res_read_q     <= res_rd.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (det_smp_read_q) begin
      det_smp_data <= det_smp_word;
    end
    if (det_ext_read_q) begin
      det_ext_data <= det_ext_word;
    end
    if (dec_chn_read_q) begin
      dec_chn_data <= dec_chn_word;
    end
    if (res_read_q) begin
      res_data <= res_word;
    end
  end

  // Slot memories, each port given to its owner only
  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    logic smp_write;
    logic smp_read;
    logic chn_write;
    logic chn_read;
    logic ext_write;
    logic ext_read;

    assign smp_write = smp_writer[k] && smp_wr_valid && (wr_slot == SLOT_IDX_W'(k));
    assign smp_read  = smp_det[k] && det_smp_rd.valid && (det_smp_rd.slot == SLOT_IDX_W'(k));
    assign chn_write = llr_det[k] && det_chn_wr.valid && (det_chn_wr.slot == SLOT_IDX_W'(k));
    assign chn_read  = llr_dec[k] && dec_chn_rd.valid && (dec_chn_rd.slot == SLOT_IDX_W'(k));
    assign ext_write = llr_dec[k] && dec_ext_wr.valid && (dec_ext_wr.slot == SLOT_IDX_W'(k));
    assign ext_read  = llr_det[k] && det_ext_rd.valid && (det_ext_rd.slot == SLOT_IDX_W'(k));

    dsg_ram_1rw #(
        .WIDTH(SMP_WORD_W),
        .DEPTH(SMP_DEPTH)
    ) u_samples (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (smp_write || smp_read),
        .we   (smp_write),
        .addr (smp_write ? SMP_RAM_ADDR_W'(pend_addr) : SMP_RAM_ADDR_W'(det_smp_rd.addr)),
        .wdata(pend_word),
        .rdata(smp_rdata[k])
    );

    dsg_ram_1rw #(
        .WIDTH(LLR_WORD_W),
        .DEPTH(LLR_DEPTH)
    ) u_channel (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (chn_write || chn_read),
        .we   (chn_write),
        .addr (chn_write ? LLR_RAM_ADDR_W'(det_chn_wr.col) : LLR_RAM_ADDR_W'(dec_chn_rd.col)),
        .wdata(det_chn_wr.data),
        .rdata(chn_rdata[k])
    );

    dsg_ram_1rw #(
        .WIDTH(LLR_WORD_W),
        .DEPTH(LLR_DEPTH)
    ) u_extrinsic (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (ext_write || ext_read),
        .we   (ext_write),
        .addr (ext_write ? LLR_RAM_ADDR_W'(dec_ext_wr.col) : LLR_RAM_ADDR_W'(det_ext_rd.col)),
        .wdata(dec_ext_wr.data),
        .rdata(ext_rdata[k])
    );

`ifndef SYNTHESIS
    samples_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(smp_write && smp_read));

    channel_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(chn_write && chn_read));

    extrinsic_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(ext_write && ext_read));
`endif
  end

  // Result entries
  for (genvar e = 0; e < RESULTS; e++) begin : g_entry
    logic res_write;
    logic res_read;

    assign res_write = entry_dec[e] && dec_res_wr.valid && (dec_res_wr.entry == ENTRY_IDX_W'(e));
    assign res_read  = entry_out[e] && res_rd.valid && (res_rd.entry == ENTRY_IDX_W'(e));

    dsg_ram_1rw #(
        .WIDTH(RES_WORD_W),
        .DEPTH(RES_DEPTH)
    ) u_result (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (res_write || res_read),
        .we   (res_write),
        .addr (res_write ? RES_RAM_ADDR_W'(dec_res_wr.addr) : RES_RAM_ADDR_W'(res_rd.addr)),
        .wdata(dec_res_wr.data),
        .rdata(res_rdata[e])
    );

`ifndef SYNTHESIS
    result_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(res_write && res_read));
`endif
  end

`ifndef SYNTHESIS
  initial begin
    assert (SMP_PER_WORD % LANES == 0)
    else $fatal(1, "dsg_sbuf_mem: lanes must divide the samples of a word");
  end

  sample_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) smp_wr_valid |-> 32'(pend_addr) < SMP_DEPTH);
`endif

endmodule
