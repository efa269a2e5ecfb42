// Handshaked bundle crossing

// Assertions are disabled by the resets, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_cdc_bundle #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             send,
    input  logic [WIDTH-1:0] send_data,
    output logic             busy,
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic             valid,
    output logic [WIDTH-1:0] data
);
  // verilator lint_on SYNCASYNCNET

  // Source side, hold the bundle until the acknowledge toggle returns
  logic             req_toggle;
  logic             ack_at_src;
  logic [WIDTH-1:0] hold;
  logic             req_at_dst;
  logic             ack_toggle;
  logic             take;

  assign busy = req_toggle != ack_at_src;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      req_toggle <= 1'b0;
    end else if (send && !busy) begin
      req_toggle <= ~req_toggle;
    end
  end

  always_ff @(posedge src_clk) begin
    if (send && !busy) begin
      hold <= send_data;
    end
  end

  dsg_sync u_ack_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (ack_toggle),
      .q    (ack_at_src)
  );

  // Destination side, take the bundle on each request toggle
  assign take = req_at_dst != ack_toggle;

  dsg_sync u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (req_toggle),
      .q    (req_at_dst)
  );

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      ack_toggle <= 1'b0;
      valid      <= 1'b0;
    end else begin
      ack_toggle <= req_at_dst;
      valid      <= take;
    end
  end

  // The source holds the bundle stable from its toggle until the acknowledge returns
  always_ff @(posedge dst_clk) begin
    if (take) begin
      data <= hold;
    end
  end

`ifndef SYNTHESIS
  no_send_while_busy :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) send |-> !busy);

  hold_stable_while_busy :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) busy |=> $stable(hold) || !busy);
`endif

endmodule
