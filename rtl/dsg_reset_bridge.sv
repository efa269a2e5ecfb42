// Reset bridge between the channel and host domains

module dsg_reset_bridge (
  input  logic clk,
  input  logic rst_n,
  input  logic host_clk,
  input  logic host_rst_n,
  output logic chan_rst_n,
  output logic host_core_rst_n,
  output logic chan_xing_rst_n,
  output logic host_xing_rst_n,
  output logic host_chan_reset
);
endmodule
