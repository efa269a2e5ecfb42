// Read stream cover points

module dsg_cover_fmt
  import dsg_pkg::*;
(
    input logic        host_clk,
    input logic        host_rst_n,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        stat_valid,
    input dsg_status_t stat
);

  // Backpressure from the sink
  read_stream_backpressure :
  cover property (@(posedge host_clk) host_rst_n && m_axis_tvalid && !m_axis_tready);

  // Packet completed with filler after a channel reset
  record_filled :
  cover property (@(posedge host_clk) host_rst_n && stat_valid && stat.aborted &&
                  stat.reason == END_ABORTED);

endmodule

bind dsg_fmt dsg_cover_fmt u_cover_fmt (
    .host_clk     (host_clk),
    .host_rst_n   (host_rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .stat_valid   (stat_valid),
    .stat         (stat)
);
