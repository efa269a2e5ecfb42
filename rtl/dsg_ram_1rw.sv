// Single-port RAM wrapper

module dsg_ram_1rw #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Arrays over 4,096 bits map to macros at synthesis
`ifdef SYNTHESIS
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

`ifdef SYNTHESIS
  // Macro shapes, depth and width
  localparam int unsigned KINDS = 9;
  localparam int unsigned MACRO_DEPTH[KINDS] = '{256, 2048, 64, 128, 256, 256, 256, 256, 512};
  localparam int unsigned MACRO_WIDTH[KINDS] = '{256, 39, 256, 64, 32, 34, 128, 64, 8};
  localparam int unsigned MACRO_OVERHEAD = 16384;

  // Pick the shape with the fewest bits in total, counting a fixed overhead per macro
  function automatic int unsigned pick_kind();
    int unsigned best;
    int unsigned best_cost;
    best = 0;
    best_cost = '1;
    for (int unsigned k = 0; k < KINDS; k++) begin
      int unsigned columns;
      int unsigned rows;
      int unsigned cost;
      columns = (WIDTH + MACRO_WIDTH[k] - 1) / MACRO_WIDTH[k];
      rows = (DEPTH + MACRO_DEPTH[k] - 1) / MACRO_DEPTH[k];
      cost = columns * rows * (MACRO_DEPTH[k] * MACRO_WIDTH[k] + MACRO_OVERHEAD);
      if (cost < best_cost) begin
        best = k;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  if (USE_MACRO) begin : g_macro
    localparam int unsigned KIND = pick_kind();
    localparam int unsigned MD = MACRO_DEPTH[KIND];
    localparam int unsigned MW = MACRO_WIDTH[KIND];
    localparam int unsigned MA = $clog2(MD);
    localparam int unsigned COLUMNS = (WIDTH + MW - 1) / MW;
    localparam int unsigned ROWS = (DEPTH + MD - 1) / MD;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_SPAN = 1 << ROW_W;

    logic [COLUMNS*MW-1:0]                 wide_wdata;
    logic [  ROW_SPAN-1:0][COLUMNS*MW-1:0] row_rdata;
    logic [        MA-1:0]                 macro_addr;
    logic [     ROW_W-1:0]                 row;
    logic [     ROW_W-1:0]                 read_row;

    assign wide_wdata = (COLUMNS * MW)'(wdata);
    assign macro_addr = MA'(addr);

    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr >> MA);
    end else begin : g_one_row
      assign row = '0;
    end

    // Remember which row answers the read
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];

    // Read zeros from the rows past the last, so that the row select never passes the end
    for (genvar r = ROWS; r < ROW_SPAN; r++) begin : g_row_pad
      assign row_rdata[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;
      assign select = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_col
        logic [MW-1:0] macro_wdata;
        logic [MW-1:0] macro_rdata;
        assign macro_wdata = wide_wdata[c*MW+:MW];
        assign row_rdata[r][c*MW+:MW] = macro_rdata;

        if (KIND == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (KIND == 1) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (KIND == 2) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (KIND == 3) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (KIND == 4) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (KIND == 5) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (KIND == 6) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (KIND == 7) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end
      end
    end
  end
`endif

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    // Read or write one whole word
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

`ifndef SYNTHESIS
  addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> (32'(addr) < DEPTH));
`endif

endmodule
