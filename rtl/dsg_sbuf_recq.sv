// Sector record queue

module dsg_sbuf_recq
  import dsg_pkg::*;
#(
    parameter int unsigned FIN_PORTS = 3,
    parameter int unsigned DEPTH = RECORDS
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        open,
    output logic                                        accept,
    output logic     [      SEQ_W-1:0]                  accept_seq,
    output logic                                        refuse,
    input  logic     [  FIN_PORTS-1:0]                  fin_valid,
    input  logic     [  FIN_PORTS-1:0][      SEQ_W-1:0] fin_seq,
    input  dsg_rec_t [  FIN_PORTS-1:0]                  fin_rec,
    output logic                                        rec_valid,
    output dsg_rec_t                                    rec,
    input  logic                                        rec_take,
    input  logic                                        rec_release,
    output logic                                        release_entry_valid,
    output logic     [ENTRY_IDX_W-1:0]                  release_entry,
    output logic     [      SEQ_W-1:0]                  take_seq,
    output logic     [      DEPTH-1:0]                  rec_done,
    output logic     [      DEPTH-1:0]                  rec_open,
    output logic     [      DEPTH-1:0]                  rec_data,
    output logic     [      DEPTH-1:0][ENTRY_IDX_W-1:0] rec_entry,
    output logic     [      DEPTH-1:0][      SEQ_W-1:0] rec_seq,
    output logic     [  FIN_PORTS-1:0]                  stage_valid,
    output logic     [  FIN_PORTS-1:0][      SEQ_W-1:0] stage_seq,
    output dsg_rec_t [  FIN_PORTS-1:0]                  stage_rec
);

  localparam int unsigned QIDX_W = $clog2(DEPTH);

  dsg_rec_t [DEPTH-1:0] store;
  logic [SEQ_W-1:0] head_seq;
  logic [SEQ_W-1:0] tail_seq;
  logic [SEQ_W-1:0] count;
  logic [QIDX_W-1:0] head_idx;
  logic [QIDX_W-1:0] take_idx;
  logic [QIDX_W-1:0] tail_idx;
  logic full;

  assign head_idx = head_seq[QIDX_W-1:0];
  assign take_idx = take_seq[QIDX_W-1:0];
  assign tail_idx = tail_seq[QIDX_W-1:0];
  assign count = tail_seq - head_seq;
  assign full = count == SEQ_W'(DEPTH);

  // Accept or refuse one clock after open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept     <= 1'b0;
      refuse     <= 1'b0;
      accept_seq <= '0;
    end else begin
      accept <= open && !full;
      refuse <= open && full;
      if (open && !full) begin
        accept_seq <= tail_seq;
      end
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seq <= '0;
      take_seq <= '0;
      tail_seq <= '0;
    end else begin
      if (open && !full) begin
        tail_seq <= tail_seq + SEQ_W'(1);
      end
      if (rec_take && rec_valid) begin
        take_seq <= take_seq + SEQ_W'(1);
      end
      if (rec_release) begin
        head_seq <= head_seq + SEQ_W'(1);
      end
    end
  end

  // Stage the finished records for a clock, so that no unit response reaches the store
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_seq   <= '0;
      stage_rec   <= '0;
    end else begin
      stage_valid <= fin_valid;
      for (int port = 0; port < FIN_PORTS; port++) begin
        if (fin_valid[port]) begin
          stage_seq[port] <= fin_seq[port];
          stage_rec[port] <= fin_rec[port];
        end
      end
    end
  end

  // Record fields and done flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_done <= '0;
      store    <= '0;
    end else begin
      if (open && !full) begin
        rec_done[tail_idx] <= 1'b0;
      end
      for (int port = 0; port < FIN_PORTS; port++) begin
        if (stage_valid[port]) begin
          rec_done[stage_seq[port][QIDX_W-1:0]] <= 1'b1;
          store[stage_seq[port][QIDX_W-1:0]]    <= stage_rec[port];
        end
      end
    end
  end

  // Oldest record to the output
  assign rec_valid = (take_seq != tail_seq) && rec_done[take_idx];
  assign rec = store[take_idx];

  // Outstanding records, by queue position
  for (genvar q = 0; q < DEPTH; q++) begin : g_view
    logic [QIDX_W-1:0] position;
    logic [ SEQ_W-1:0] offset;
    assign position = QIDX_W'(q) - head_idx;
    assign offset = SEQ_W'(position);
    assign rec_open[q] = offset < count;
    assign rec_data[q] = store[q].has_data;
    assign rec_entry[q] = store[q].entry;
    assign rec_seq[q] = head_seq + offset;
  end

  // Entry freed by a release
  assign release_entry_valid = rec_release && store[head_idx].has_data;
  assign release_entry = store[head_idx].entry;

`ifndef SYNTHESIS
  logic [SEQ_W-1:0] taken_count;
  logic [SEQ_W-1:0] done_count;

  assign taken_count = take_seq - head_seq;
  assign done_count  = tail_seq - take_seq;

  take_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rec_take |-> rec_valid);

  release_needs_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rec_release |-> taken_count != '0);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= SEQ_W'(DEPTH));

  take_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) taken_count <= count);

  answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept && refuse));

  for (genvar port = 0; port < FIN_PORTS; port++) begin : g_fin_check
    fin_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid[port] |-> (SEQ_W'(fin_seq[port] - take_seq) < done_count));

    fin_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid[port] |-> !rec_done[fin_seq[port][QIDX_W-1:0]]);

    stage_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[port] |-> !rec_done[stage_seq[port][QIDX_W-1:0]]);

    stage_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[port] |-> (SEQ_W'(stage_seq[port] - take_seq) < done_count));

    fin_seq_field :
    assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid[port] |-> fin_rec[port].seq == fin_seq[port]);

    for (genvar other = port + 1; other < FIN_PORTS; other++) begin : g_pair
      fin_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        fin_valid[port] && fin_valid[other] |-> fin_seq[port] != fin_seq[other]);
    end

    for (genvar staged = 0; staged < FIN_PORTS; staged++) begin : g_staged
      fin_not_staged :
      assert property (@(posedge clk) disable iff (!rst_n)
        fin_valid[port] && stage_valid[staged] |-> fin_seq[port] != stage_seq[staged]);
    end
  end
`endif

endmodule
