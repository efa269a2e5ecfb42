// Stream FIFO cover points

module dsg_cover_fifo #(
    parameter int unsigned DEPTH = 16
) (
    input logic wr_clk,
    input logic wr_rst_n,
    input logic wr_valid,
    input logic wr_ready,
    input logic rd_clk,
    input logic rd_rst_n,
    input logic rd_valid
);

  // The read stream's FIFO holds 16 words and the write stream's 32
  localparam int unsigned READ_DEPTH = 16;
  localparam int unsigned WRITE_DEPTH = 32;

  logic open;
  logic filled;
  logic full;
  logic empty;

  // Count full only once the crossing has opened, and empty only once it has held a word
  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      open <= 1'b0;
    end else if (wr_ready) begin
      open <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      filled <= 1'b0;
    end else if (rd_valid) begin
      filled <= 1'b1;
    end
  end

  assign full  = wr_rst_n && open && wr_valid && !wr_ready;
  assign empty = rd_rst_n && filled && !rd_valid;

  if (DEPTH == READ_DEPTH) begin : g_read
    read_fifo_full :
    cover property (@(posedge wr_clk) full);
    read_fifo_empty :
    cover property (@(posedge rd_clk) empty);
  end else if (DEPTH == WRITE_DEPTH) begin : g_write
    write_fifo_full :
    cover property (@(posedge wr_clk) full);
    write_fifo_empty :
    cover property (@(posedge rd_clk) empty);
  end

endmodule

bind dsg_cdc_fifo dsg_cover_fifo #(
    .DEPTH(DEPTH)
) u_cover_fifo (
    .wr_clk  (wr_clk),
    .wr_rst_n(wr_rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .rd_clk  (rd_clk),
    .rd_rst_n(rd_rst_n),
    .rd_valid(rd_valid)
);
