// Decoder issue order and column scoreboard

module dsg_ldpc_issue
  import dsg_pkg::*;
  import dsg_code_pkg::*;
  import dsg_ldpc_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  state_e                  state,
    input  logic                    flush,
    input  logic                    iter_end,
    input  logic                    wr_valid,
    input  logic   [ COL_IDX_W-1:0] wr_col,
    input  logic   [APP_BANK_W-1:0] wr_bank,
    output sched_t                  cand,
    output logic                    cand_last,
    output logic                    issue,
    output logic   [    EDGE_W-1:0] issue_edge,
    output logic   [   LAYER_W-1:0] issue_layer,
    output logic   [     IDX_W-1:0] issue_pos,
    output logic   [  Q_BANK_W-1:0] issue_qbank,
    output logic   [ CODE_COLS-1:0] pending
);

  logic   [  EDGE_W-1:0] look_edge;
  sched_t                cand_next;
  logic                  issue_more;
  logic                  stall;
  logic   [COL_SPAN-1:0] pending_span;
  logic   [        15:0] stall_clocks;

  // Hold the next two circulants of the schedule in registers
  // The table lookup stays off the stall path, which decides the issue, the RAM enables and the
  // scoreboard update in one clock.
  assign cand_last = (32'(issue_pos) == LAYER_LEN[issue_layer] - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand      <= sched_entry('0);
      cand_next <= sched_entry(EDGE_W'(1));
      look_edge <= EDGE_W'(2);
    end else if (flush || iter_end) begin
      cand      <= sched_entry('0);
      cand_next <= sched_entry(EDGE_W'(1));
      look_edge <= EDGE_W'(2);
    end else if (issue) begin
      cand      <= cand_next;
      cand_next <= sched_entry(look_edge);
      look_edge <= look_edge + 1'b1;
    end
  end

  // Issue unless the column awaits its write or its bank is being written
  assign issue_more = (state == ST_ITER) && (32'(issue_edge) < CODE_EDGES);
  assign pending_span = COL_SPAN'(pending);
  assign stall = pending_span[cand.col] || (wr_valid && (wr_bank == cand.bank));
  assign issue = issue_more && !stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_edge   <= '0;
      issue_layer  <= '0;
      issue_pos    <= '0;
      issue_qbank  <= '0;
      pending      <= '0;
      stall_clocks <= '0;
    end else if (flush) begin
      issue_edge   <= '0;
      issue_layer  <= '0;
      issue_pos    <= '0;
      issue_qbank  <= '0;
      pending      <= '0;
      stall_clocks <= '0;
    end else begin
      if (iter_end) begin
        issue_edge  <= '0;
        issue_layer <= '0;
        issue_pos   <= '0;
      end else if (issue) begin
        issue_edge <= issue_edge + 1'b1;
        if (cand_last) begin
          issue_layer <= issue_layer + 1'b1;
          issue_pos   <= '0;
          issue_qbank <= (32'(issue_qbank) == Q_BANKS - 1) ? '0 : issue_qbank + 1'b1;
        end else begin
          issue_pos <= issue_pos + 1'b1;
        end
      end
      if (issue_more && stall) begin
        stall_clocks <= stall_clocks + 1'b1;
      end
      for (int c = 0; c < CODE_COLS; c++) begin
        if (issue && (32'(cand.col) == c)) begin
          pending[c] <= 1'b1;
        end else if (wr_valid && (32'(wr_col) == c)) begin
          pending[c] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  issue_only_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !pending[cand.col]);
  write_clears_pending :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> pending[wr_col]);
  issue_while_iterating :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (state == ST_ITER));
`endif

endmodule
