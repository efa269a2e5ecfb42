// Write path cover points

module dsg_cover_wr
  import dsg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic write_gate,
    input logic zone_busy,
    input logic host_clk,
    input logic host_rst_n,
    input logic s_axis_tvalid,
    input logic s_axis_tready
);

  logic write_gate_q;
  logic open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_gate_q <= 1'b0;
    end else begin
      write_gate_q <= write_gate;
    end
  end

  // Count backpressure only once the stream has opened after a reset
  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      open <= 1'b0;
    end else if (s_axis_tready) begin
      open <= 1'b1;
    end
  end

  // Backpressure toward the source
  write_stream_backpressure :
  cover property (@(posedge host_clk) host_rst_n && open && s_axis_tvalid && !s_axis_tready);

  // Write gate refused while a commit is pending
  write_gate_busy :
  cover property (@(posedge clk) rst_n && write_gate && !write_gate_q && zone_busy);

endmodule

bind dsg_wr dsg_cover_wr u_cover_wr (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_gate   (write_gate),
    .zone_busy    (zone_busy),
    .host_clk     (host_clk),
    .host_rst_n   (host_rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready)
);
