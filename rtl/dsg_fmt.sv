// Sector output formatter and read stream

// Assertions are disabled by the resets, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_fmt
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          chan_xing_rst_n,
    input  logic                          rec_valid,
    input  dsg_rec_t                      rec,
    output logic                          rec_ready,
    output logic                          rec_release,
    output dsg_res_rd_t                   res_rd,
    input  logic         [RES_WORD_W-1:0] res_data,
    input  logic                          host_clk,
    input  logic                          host_rst_n,
    input  logic                          host_xing_rst_n,
    input  logic                          host_chan_reset,
    output logic                          m_axis_tvalid,
    input  logic                          m_axis_tready,
    output logic         [    AXIS_W-1:0] m_axis_tdata,
    output logic                          m_axis_tlast,
    output logic                          stat_valid,
    output dsg_status_t                   stat,
    output dsg_rd_info_t                  stat_rd_info
);
  // verilator lint_on SYNCASYNCNET

  // Carry only the first reader's amplitude in a one-reader build, the rest reads 0
  localparam int unsigned INFO_W = (CFG.readers > 1) ? $bits(dsg_rd_info_t) : AMP_W;
  localparam int unsigned FIFO_W = AXIS_W + 1 + INFO_W;
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned CREDIT_W = 5;

  // Crossing state seen by the channel side
  logic xing_ready;

  dsg_sync #(
      .WIDTH(1)
  ) u_xing_ready (
      .clk  (clk),
      .rst_n(chan_xing_rst_n),
      .d    (1'b1),
      .q    (xing_ready)
  );

  // Channel side
  logic              wr_valid;
  logic              wr_ready;
  logic [FIFO_W-1:0] wr_data;

  dsg_fmt_chan #(
      .FIFO_W(FIFO_W),
      .INFO_W(INFO_W)
  ) u_chan (
      .clk       (clk),
      .rst_n     (rst_n),
      .xing_ready(xing_ready),
      .rec_valid (rec_valid),
      .rec       (rec),
      .rec_ready (rec_ready),
      .res_rd    (res_rd),
      .res_data  (res_data),
      .fifo_valid(wr_valid),
      .fifo_ready(wr_ready),
      .fifo_data (wr_data)
  );

  // Stream crossing
  logic              rd_valid;
  logic              rd_ready;
  logic [FIFO_W-1:0] rd_data;

  dsg_cdc_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .wr_clk  (clk),
      .wr_rst_n(chan_xing_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (host_clk),
      .rd_rst_n(host_xing_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data)
  );

  // Host side
  logic [CREDIT_W-1:0] credit_gray;

  dsg_fmt_host #(
      .FIFO_W  (FIFO_W),
      .INFO_W  (INFO_W),
      .CREDIT_W(CREDIT_W)
  ) u_host (
      .host_clk       (host_clk),
      .host_rst_n     (host_rst_n),
      .host_chan_reset(host_chan_reset),
      .fifo_valid     (rd_valid),
      .fifo_ready     (rd_ready),
      .fifo_data      (rd_data),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tlast   (m_axis_tlast),
      .stat_valid     (stat_valid),
      .stat           (stat),
      .stat_rd_info   (stat_rd_info),
      .credit_rst_n   (host_xing_rst_n),
      .credit_gray    (credit_gray)
  );

  // Credits back to the channel, one release per status word sent
  logic [CREDIT_W-1:0] credit_gray_at_chan;
  logic [CREDIT_W-1:0] credit_bin;
  logic [CREDIT_W-1:0] released;

  dsg_sync #(
      .WIDTH(CREDIT_W)
  ) u_credit_sync (
      .clk  (clk),
      .rst_n(chan_xing_rst_n),
      .d    (credit_gray),
      .q    (credit_gray_at_chan)
  );

  always_comb begin
    credit_bin[CREDIT_W-1] = credit_gray_at_chan[CREDIT_W-1];
    for (int b = CREDIT_W - 2; b >= 0; b--) begin
      credit_bin[b] = credit_bin[b+1] ^ credit_gray_at_chan[b];
    end
  end

  assign rec_release = credit_bin != released;

  always_ff @(posedge clk or negedge chan_xing_rst_n) begin
    if (!chan_xing_rst_n) begin
      released <= '0;
    end else if (rec_release) begin
      released <= released + CREDIT_W'(1);
    end
  end

`ifndef SYNTHESIS
  // Outstanding records, taken and not yet released
  logic [CREDIT_W:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + (CREDIT_W + 1)'(rec_ready && rec_valid)
          - (CREDIT_W + 1)'(rec_release);
    end
  end

  release_after_take :
  assert property (@(posedge clk) disable iff (!rst_n || !chan_xing_rst_n)
    rec_release |-> outstanding != '0 || (rec_ready && rec_valid));

  // Skip the clock that releases the crossing reset, which can be low for a single clock
  credit_gray_one_bit :
  assert property (@(posedge host_clk) disable iff (!host_xing_rst_n) host_xing_rst_n |-> $onehot0(
      credit_gray ^ $past(credit_gray)
  ));
`endif

endmodule
