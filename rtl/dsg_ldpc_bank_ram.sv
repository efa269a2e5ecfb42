// Banked single-port memory with one read and one write per clock

module dsg_ldpc_bank_ram #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 36,
    parameter int unsigned BANKS = 4,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned BANK_SPAN = 1 << BANK_W
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              rd_valid,
    input  logic [BANK_W-1:0] rd_bank,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_valid,
    input  logic [BANK_W-1:0] wr_bank,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  logic [BANK_SPAN-1:0][WIDTH-1:0] bank_data;
  logic [BANK_W-1:0] rd_bank_q;

  // Read zeros from the banks past the last, so that no select passes the end
  for (genvar b = BANKS; b < BANK_SPAN; b++) begin : g_bank_pad
    assign bank_data[b] = '0;
  end

  // One single-port RAM per bank, the write taking the port when both meet
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_rd;
    logic bank_wr;

    assign bank_rd = rd_valid && (32'(rd_bank) == b);
    assign bank_wr = wr_valid && (32'(wr_bank) == b);

    dsg_ram_1rw #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (bank_rd || bank_wr),
        .we   (bank_wr),
        .addr (bank_wr ? wr_addr : rd_addr),
        .wdata(wr_data),
        .rdata(bank_data[b])
    );
  end

  // Select the bank read in the previous clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= '0;
    end else if (rd_valid) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign rd_data = bank_data[rd_bank_q];

`ifndef SYNTHESIS
  one_access_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_valid && wr_valid) |-> (rd_bank != wr_bank));
  read_bank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (32'(rd_bank) < BANKS));
  write_bank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> (32'(wr_bank) < BANKS));
`endif

endmodule
