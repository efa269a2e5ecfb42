// Decoder write-back datapath and convergence test

module dsg_ldpc_wb
  import dsg_pkg::*;
  import dsg_code_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            flush,
    input  logic                            in_valid,
    input  logic [COL_IDX_W-1:0]            in_col,
    input  logic [     CIRC-1:0][APP_W-1:0] in_app,
    input  logic [     CIRC-1:0][LLR_W-1:0] in_chn,
    output logic                            out_valid,
    output logic [COL_IDX_W-1:0]            out_col,
    output logic [     CIRC-1:0][LLR_W-1:0] out_ext,
    output logic [     CIRC-1:0]            out_decision,
    output logic                            conv_valid,
    output logic                            converged
);

  localparam int unsigned ROT_W = $clog2(CIRC);
  localparam int unsigned ROW_W = $clog2(CODE_ROWS);
  localparam logic signed [APP_W:0] EXT_HI = (APP_W + 1)'((1 << (LLR_W - 1)) - 1);
  localparam logic signed [APP_W:0] EXT_LO = -EXT_HI;

  logic [           CIRC-1:0][  APP_W:0] diff;
  logic [      CODE_ROWS-1:0][ CIRC-1:0] row_next;
  logic [CODE_COL_WEIGHT-1:0][ROT_W-1:0] out_shift;
  logic [CODE_COL_WEIGHT-1:0]            out_used;
  logic [CODE_COL_WEIGHT-1:0][ROW_W-1:0] out_row;
  logic [CODE_COL_WEIGHT-1:0][ CIRC-1:0] rotated;
  logic                                  acc_valid;
  logic                                  acc_last;
  logic [CODE_COL_WEIGHT-1:0]            acc_used;
  logic [CODE_COL_WEIGHT-1:0][ROW_W-1:0] acc_row;
  logic [      CODE_ROWS-1:0][ CIRC-1:0] row_acc;
  logic                                  sum_done;
  logic                                  reduce_valid;
  logic [      CODE_ROWS-1:0]            row_nonzero;

  // Extrinsic value and decision of each bit
  always_comb begin
    for (int i = 0; i < CIRC; i++) begin
      diff[i] = (APP_W + 1)'($signed(in_app[i])) - (APP_W + 1)'($signed(in_chn[i]));
    end
  end

  // Column index bounded to the tables, which have CODE_COLS entries
  function automatic logic [COL_IDX_W-1:0] table_col(input logic [COL_IDX_W-1:0] col);
    return (32'(col) < CODE_COLS) ? col : '0;
  endfunction

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_col <= in_col;
      for (int k = 0; k < CODE_COL_WEIGHT; k++) begin
        out_shift[k] <= ROT_W'(COL_SHIFT[table_col(in_col)][k]);
        out_used[k]  <= (COL_ROW[table_col(in_col)][k] >= 0);
        out_row[k]   <= ROW_W'(COL_ROW[table_col(in_col)][k]);
      end
      for (int i = 0; i < CIRC; i++) begin
        if ($signed(diff[i]) > EXT_HI) begin
          out_ext[i] <= EXT_HI[LLR_W-1:0];
        end else if ($signed(diff[i]) < EXT_LO) begin
          out_ext[i] <= EXT_LO[LLR_W-1:0];
        end else begin
          out_ext[i] <= diff[i][LLR_W-1:0];
        end
        out_decision[i] <= in_app[i][APP_W-1];
      end
    end
  end

  // Rotate the decisions once per circulant of the column
  for (genvar k = 0; k < CODE_COL_WEIGHT; k++) begin : g_rot
    dsg_ldpc_rotate #(
        .ELEM_W(1),
        .COUNT (CIRC)
    ) u_rotate (
        .clk     (clk),
        .in_data (out_decision),
        .shift   (out_shift[k]),
        .out_data(rotated[k])
    );
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < CODE_COL_WEIGHT; k++) begin
      acc_used[k] <= out_used[k];
      acc_row[k]  <= out_row[k];
    end
  end

  // Add into the row accumulators
  always_comb begin
    for (int r = 0; r < CODE_ROWS; r++) begin
      row_next[r] = row_acc[r];
      for (int k = 0; k < CODE_COL_WEIGHT; k++) begin
        if (acc_used[k] && (32'(acc_row[k]) == r)) begin
          row_next[r] = row_next[r] ^ rotated[k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && (in_col == '0)) begin
      row_acc <= '0;
    end else if (acc_valid) begin
      row_acc <= row_next;
    end
  end

  // Reduce the accumulators in two steps
  always_ff @(posedge clk) begin
    for (int r = 0; r < CODE_ROWS; r++) begin
      row_nonzero[r] <= |row_acc[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid    <= 1'b0;
      acc_valid    <= 1'b0;
      acc_last     <= 1'b0;
      sum_done     <= 1'b0;
      reduce_valid <= 1'b0;
      conv_valid   <= 1'b0;
      converged    <= 1'b0;
    end else if (flush) begin
      out_valid    <= 1'b0;
      acc_valid    <= 1'b0;
      acc_last     <= 1'b0;
      sum_done     <= 1'b0;
      reduce_valid <= 1'b0;
      conv_valid   <= 1'b0;
    end else begin
      out_valid    <= in_valid;
      acc_valid    <= out_valid;
      acc_last     <= out_valid && (32'(out_col) == CODE_COLS - 1);
      sum_done     <= acc_last;
      reduce_valid <= sum_done;
      conv_valid   <= reduce_valid;
      if (reduce_valid) begin
        converged <= ~|row_nonzero;
      end
    end
  end

`ifndef SYNTHESIS
  column_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (32'(in_col) < CODE_COLS));
`endif

endmodule
