// Two-port RAM wrapper, one read and one write port

module dsg_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // Arrays over 4,096 bits map to macros at synthesis
`ifdef SYNTHESIS
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

`ifdef SYNTHESIS
  // Register-file macro shapes, depth and width
  localparam int unsigned KINDS = 3;
  localparam int unsigned MACRO_DEPTH[KINDS] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTH[KINDS] = '{64, 64, 46};
  localparam int unsigned MACRO_OVERHEAD = 4096;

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
    logic [        MA-1:0]                 macro_raddr;
    logic [        MA-1:0]                 macro_waddr;
    logic [     ROW_W-1:0]                 read_row;
    logic [     ROW_W-1:0]                 write_row;
    logic [     ROW_W-1:0]                 read_row_q;

    assign wide_wdata  = (COLUMNS * MW)'(wdata);
    assign macro_raddr = MA'(raddr);
    assign macro_waddr = MA'(waddr);

    if (ROWS > 1) begin : g_rows
      assign read_row  = ROW_W'(raddr >> MA);
      assign write_row = ROW_W'(waddr >> MA);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    // Remember which row answers the read
    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    assign rdata = row_rdata[read_row_q][WIDTH-1:0];

    // Read zeros from the rows past the last, so that the row select never passes the end
    for (genvar r = ROWS; r < ROW_SPAN; r++) begin : g_row_pad
      assign row_rdata[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic read_select;
      logic write_select;
      assign read_select  = re && (read_row == ROW_W'(r));
      assign write_select = we && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_col
        logic [MW-1:0] macro_wdata;
        logic [MW-1:0] macro_rdata;
        assign macro_wdata = wide_wdata[c*MW+:MW];
        assign row_rdata[r][c*MW+:MW] = macro_rdata;

        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_select),
              .wen_in   (write_select),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wdata),
              .wmask_in ('1),
              .rdata_out(macro_rdata)
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_select),
              .wen_in   (write_select),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wdata),
              .wmask_in ('1),
              .rdata_out(macro_rdata)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_select),
              .wen_in   (write_select),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wdata),
              .wmask_in ('1),
              .rdata_out(macro_rdata)
          );
        end
      end
    end
  end
`endif

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    // Read returns the old word when both ports meet on one address
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
      if (we) begin
        mem[waddr] <= wdata;
      end
    end
  end

`ifndef SYNTHESIS
  read_in_range :
  assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH));
  write_in_range :
  assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH));
`endif

endmodule
