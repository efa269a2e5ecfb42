// Asynchronous FIFO with gray pointers

// Assertions are disabled by the resets, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_cdc_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data
);
  // verilator lint_on SYNCASYNCNET

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t to_gray(input ptr_t value);
    return value ^ (value >> 1);
  endfunction

  // Storage, written on the write clock and read on the read clock
  logic [WIDTH-1:0] storage[DEPTH];

  // Write side
  ptr_t wr_bin;
  ptr_t wr_gray;
  ptr_t rd_gray_at_wr;
  ptr_t wr_bin_next;
  logic wr_push;
  ptr_t rd_bin;
  ptr_t rd_gray;
  ptr_t wr_gray_at_rd;
  ptr_t rd_bin_next;
  logic stored;
  logic rd_pop;

  assign wr_ready = wr_gray != {~rd_gray_at_wr[PTR_W-1-:2], rd_gray_at_wr[PTR_W-3:0]};
  assign wr_push = wr_valid & wr_ready;
  assign wr_bin_next = wr_bin + ptr_t'(1);

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin  <= '0;
      wr_gray <= '0;
    end else if (wr_push) begin
      wr_bin  <= wr_bin_next;
      wr_gray <= to_gray(wr_bin_next);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      storage[wr_bin[ADDR_W-1:0]] <= wr_data;
    end
  end

  dsg_sync #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray),
      .q    (rd_gray_at_wr)
  );

  // Read side

  assign stored = rd_gray != wr_gray_at_rd;
  assign rd_pop = stored & (~rd_valid | rd_ready);
  assign rd_bin_next = rd_bin + ptr_t'(1);

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin   <= '0;
      rd_gray  <= '0;
      rd_valid <= 1'b0;
    end else begin
      if (rd_pop) begin
        rd_bin  <= rd_bin_next;
        rd_gray <= to_gray(rd_bin_next);
      end
      if (rd_pop) begin
        rd_valid <= 1'b1;
      end else if (rd_ready) begin
        rd_valid <= 1'b0;
      end
    end
  end

  // Load the output register from the oldest stored word
  always_ff @(posedge rd_clk) begin
    if (rd_pop) begin
      rd_data <= storage[rd_bin[ADDR_W-1:0]];
    end
  end

  dsg_sync #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray),
      .q    (wr_gray_at_rd)
  );

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 4 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "dsg_cdc_fifo: DEPTH must be a power of two, at least 4");
  end

  logic write_wait;
  logic read_wait;
  assign write_wait = wr_valid & ~wr_ready;
  assign read_wait  = rd_valid & ~rd_ready;

  // The valid and pointer checks skip the clock that releases a reset, whose past values were
  // sampled before the reset cleared the flops. A crossing reset can be low for a single clock.
  write_hold :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) write_wait |=> $stable(wr_data));

  write_valid_hold :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) write_wait |=> !wr_rst_n || wr_valid);

  read_hold :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) read_wait |=> $stable(rd_data));

  read_valid_hold :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) read_wait |=> !rd_rst_n || rd_valid);

  write_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_rst_n |-> $onehot0(
      wr_gray ^ $past(wr_gray)
  ));

  read_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_rst_n |-> $onehot0(
      rd_gray ^ $past(rd_gray)
  ));
`endif

endmodule
