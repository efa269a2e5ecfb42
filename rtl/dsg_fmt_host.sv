// Read stream framer in the host domain

module dsg_fmt_host
  import dsg_pkg::*;
#(
    parameter int unsigned INFO_W   = $bits(dsg_rd_info_t),
    parameter int unsigned FIFO_W   = AXIS_W + 1 + INFO_W,
    parameter int unsigned CREDIT_W = 5
) (
    input  logic                        host_clk,
    input  logic                        host_rst_n,
    input  logic                        host_chan_reset,
    input  logic                        fifo_valid,
    output logic                        fifo_ready,
    input  logic         [  FIFO_W-1:0] fifo_data,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic         [  AXIS_W-1:0] m_axis_tdata,
    output logic                        m_axis_tlast,
    output logic                        stat_valid,
    output dsg_status_t                 stat,
    output dsg_rd_info_t                stat_rd_info,
    input  logic                        credit_rst_n,
    output logic         [CREDIT_W-1:0] credit_gray
);

  localparam int unsigned COUNT_W = $clog2(HOST_WORDS + 1);

  typedef enum logic [0:0] {
    FRAME_PASS = 1'b0,
    FRAME_FILL = 1'b1
  } frame_mode_e;

  frame_mode_e                  mode;
  logic                         out_credit;
  logic        [   COUNT_W-1:0] loaded;
  logic        [STAT_SEQ_W-1:0] next_seq;
  logic                         load_free;
  logic                         load_fifo;
  logic                         load_fill;
  logic                         fill_status;
  logic                         sent;
  logic                         credit_sent;
  logic        [  CREDIT_W-1:0] credit_count;
  logic        [STAT_SEQ_W-1:0] fifo_seq;
  dsg_status_t                  aborted_status;
  logic        [    INFO_W-1:0] out_info;

  assign load_free = !m_axis_tvalid || m_axis_tready;
  assign fifo_ready = load_free && (mode == FRAME_PASS) && !host_chan_reset;
  assign load_fifo = fifo_ready && fifo_valid;
  assign load_fill = load_free && (mode == FRAME_FILL);
  assign fill_status = loaded == COUNT_W'(HOST_WORDS);
  assign sent = m_axis_tvalid && m_axis_tready;
  assign fifo_seq = fifo_data[STAT_SEQ_W-1:0];

  // Status word that closes a packet cut by a channel reset
  always_comb begin
    aborted_status = '0;
    aborted_status.seq = next_seq;
    aborted_status.reason = END_ABORTED;
    aborted_status.aborted = 1'b1;
    aborted_status.error = 1'b1;
  end

  // Output register and packet tracking
  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      mode          <= FRAME_PASS;
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= '0;
      m_axis_tlast  <= 1'b0;
      out_credit    <= 1'b0;
      out_info      <= '0;
      loaded        <= '0;
      next_seq      <= '0;
    end else begin
      if (sent) begin
        m_axis_tvalid <= 1'b0;
      end

      // Pass words from the FIFO
      if (load_fifo) begin
        m_axis_tvalid <= 1'b1;
        m_axis_tdata  <= fifo_data[AXIS_W-1:0];
        m_axis_tlast  <= fifo_data[AXIS_W];
        out_credit    <= fifo_data[AXIS_W];
        out_info      <= fifo_data[AXIS_W+1+:INFO_W];
        if (fifo_data[AXIS_W]) begin
          loaded   <= '0;
          next_seq <= fifo_seq + STAT_SEQ_W'(1);
        end else begin
          loaded <= loaded + COUNT_W'(1);
        end
      end

      // Complete a packet that the channel reset cut
      if (load_fill) begin
        m_axis_tvalid <= 1'b1;
        out_credit    <= 1'b0;
        out_info      <= '0;
        if (fill_status) begin
          m_axis_tdata <= aborted_status;
          m_axis_tlast <= 1'b1;
          loaded       <= '0;
          next_seq     <= '0;
          mode         <= FRAME_PASS;
        end else begin
          m_axis_tdata <= '0;
          m_axis_tlast <= 1'b0;
          loaded       <= loaded + COUNT_W'(1);
        end
      end

      // Channel reset: no credit for a word loaded before it, numbering restarts
      if (host_chan_reset) begin
        if (!load_fill) begin
          out_credit <= 1'b0;
        end
        if (mode == FRAME_PASS && loaded != '0) begin
          mode <= FRAME_FILL;
        end
        if (mode == FRAME_PASS && loaded == '0) begin
          next_seq <= '0;
        end
      end
    end
  end

  // Status copy for the registers
  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      stat_valid   <= 1'b0;
      stat         <= '0;
      stat_rd_info <= '0;
    end else begin
      stat_valid <= sent && m_axis_tlast;
      if (sent && m_axis_tlast) begin
        stat         <= m_axis_tdata;
        stat_rd_info <= $bits(dsg_rd_info_t)'(out_info);
      end
    end
  end

  // Credit count for status words that came through the FIFO
  assign credit_sent = sent && m_axis_tlast && out_credit;

  always_ff @(posedge host_clk or negedge credit_rst_n) begin
    if (!credit_rst_n) begin
      credit_count <= '0;
      credit_gray  <= '0;
    end else if (credit_sent) begin
      credit_count <= credit_count + CREDIT_W'(1);
      credit_gray  <= (credit_count + CREDIT_W'(1)) ^ ((credit_count + CREDIT_W'(1)) >> 1);
    end
  end

`ifndef SYNTHESIS
  stream_hold :
  assert property (@(posedge host_clk) disable iff (!host_rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));

  status_after_data :
  assert property (@(posedge host_clk) disable iff (!host_rst_n)
    load_fifo && !fifo_data[AXIS_W] |-> loaded < COUNT_W'(HOST_WORDS));

  no_fill_while_passing :
  assert property (@(posedge host_clk) disable iff (!host_rst_n) !(load_fifo && load_fill));
`endif

endmodule
