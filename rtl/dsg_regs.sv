// APB4 registers and zone table

// Assertions are disabled by the resets, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_regs
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE,
    parameter type srv_res_t = dsg_srv_pkg::dsg_srv_result_t
) (
    input  logic                            host_clk,
    input  logic                            host_rst_n,
    input  logic                            host_xing_rst_n,
    input  logic                            host_chan_reset,
    input  logic                            psel,
    input  logic                            penable,
    input  logic                            pwrite,
    input  logic           [APB_ADDR_W-1:0] paddr,
    input  logic           [          31:0] pwdata,
    input  logic           [           3:0] pstrb,
    input  logic           [           2:0] pprot,
    output logic                            pready,
    output logic           [          31:0] prdata,
    output logic                            pslverr,
    output logic                            irq,
    input  logic                            stat_valid,
    input  dsg_status_t                     stat,
    input  dsg_rd_info_t                    stat_rd_info,
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            chan_xing_rst_n,
    input  logic                            chan_idle,
    output dsg_set_t                        set,
    output logic                            set_load,
    output logic                            zone_busy,
    input  logic                            overrun_pulse,
    input  logic                            wr_status_valid,
    input  dsg_wr_status_t                  wr_status,
    input  logic                            srv_res_send,
    input  srv_res_t                        srv_res,
    output logic                            srv_res_busy,
    output logic                            srv_valid,
    output srv_res_t                        srv_result
);
  // verilator lint_on SYNCASYNCNET

  localparam int unsigned SET_W = $bits(dsg_set_t);
  localparam int unsigned ACTIVE_W = 1 + ZONE_IDX_W + EPOCH_W;
  localparam int unsigned WR_STATUS_W = $bits(dsg_wr_status_t);
  localparam int unsigned SRV_RESULT_W = $bits(srv_res_t);

  logic                            commit_send;
  dsg_set_t                        commit_sent;
  logic                            commit_busy;
  logic                            commit_valid;
  dsg_set_t                        commit_received;
  logic                            active_send;
  logic                            active_busy;
  logic                            active_valid;
  logic           [ZONE_IDX_W-1:0] active_zone;
  logic           [   EPOCH_W-1:0] active_epoch;
  logic                            active_update;
  logic                            active_valid_host;
  logic           [ZONE_IDX_W-1:0] active_zone_host;
  logic           [   EPOCH_W-1:0] active_epoch_host;
  logic                            wr_event;
  dsg_wr_status_t                  wr_status_host;
  logic                            wr_busy;
  logic                            overrun_toggle;
  logic                            overrun_toggle_host;
  logic                            overrun_toggle_seen;
  logic                            overrun_event;
  logic                            srv_event;
  srv_res_t                        srv_data;

  // Host side
  dsg_regs_host #(
      .CFG      (CFG),
      .srv_res_t(srv_res_t)
  ) u_host (
      .host_clk       (host_clk),
      .host_rst_n     (host_rst_n),
      .host_chan_reset(host_chan_reset),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .irq            (irq),
      .stat_valid     (stat_valid),
      .stat           (stat),
      .stat_rd_info   (stat_rd_info),
      .commit_send    (commit_send),
      .commit_set     (commit_sent),
      .commit_busy    (commit_busy),
      .active_update  (active_update),
      .active_valid   (active_valid_host),
      .active_zone    (active_zone_host),
      .active_epoch   (active_epoch_host),
      .overrun_event  (overrun_event),
      .wr_event       (wr_event),
      .wr_status      (wr_status_host),
      .srv_event      (srv_event),
      .srv_data       (srv_data),
      .srv_valid      (srv_valid),
      .srv_result     (srv_result)
  );

  // Zone set, host to channel
  dsg_cdc_bundle #(
      .WIDTH(SET_W)
  ) u_commit_xing (
      .src_clk  (host_clk),
      .src_rst_n(host_xing_rst_n),
      .send     (commit_send),
      .send_data(commit_sent),
      .busy     (commit_busy),
      .dst_clk  (clk),
      .dst_rst_n(chan_xing_rst_n),
      .valid    (commit_valid),
      .data     (commit_received)
  );

  // Channel side
  dsg_regs_chan u_chan (
      .clk         (clk),
      .rst_n       (rst_n),
      .chan_idle   (chan_idle),
      .commit_valid(commit_valid),
      .commit_set  (commit_received),
      .set         (set),
      .set_load    (set_load),
      .zone_busy   (zone_busy),
      .active_send (active_send),
      .active_busy (active_busy),
      .active_valid(active_valid),
      .active_zone (active_zone),
      .active_epoch(active_epoch)
  );

  // Active set report, channel to host
  dsg_cdc_bundle #(
      .WIDTH(ACTIVE_W)
  ) u_active_xing (
      .src_clk  (clk),
      .src_rst_n(chan_xing_rst_n),
      .send     (active_send),
      .send_data({active_valid, active_zone, active_epoch}),
      .busy     (active_busy),
      .dst_clk  (host_clk),
      .dst_rst_n(host_xing_rst_n),
      .valid    (active_update),
      .data     ({active_valid_host, active_zone_host, active_epoch_host})
  );

  // Write sector status, channel to host
  dsg_cdc_bundle #(
      .WIDTH(WR_STATUS_W)
  ) u_wr_status_xing (
      .src_clk  (clk),
      .src_rst_n(chan_xing_rst_n),
      .send     (wr_status_valid),
      .send_data(wr_status),
      .busy     (wr_busy),
      .dst_clk  (host_clk),
      .dst_rst_n(host_xing_rst_n),
      .valid    (wr_event),
      .data     (wr_status_host)
  );

  // Servo results, channel to host
  dsg_cdc_bundle #(
      .WIDTH(SRV_RESULT_W)
  ) u_srv_xing (
      .src_clk  (clk),
      .src_rst_n(chan_xing_rst_n),
      .send     (srv_res_send),
      .send_data(srv_res),
      .busy     (srv_res_busy),
      .dst_clk  (host_clk),
      .dst_rst_n(host_xing_rst_n),
      .valid    (srv_event),
      .data     (srv_data)
  );

  // Overrun pulses, channel to host as a toggle
  always_ff @(posedge clk or negedge chan_xing_rst_n) begin
    if (!chan_xing_rst_n) begin
      overrun_toggle <= 1'b0;
    end else if (overrun_pulse) begin
      overrun_toggle <= ~overrun_toggle;
    end
  end

  dsg_sync u_overrun_sync (
      .clk  (host_clk),
      .rst_n(host_xing_rst_n),
      .d    (overrun_toggle),
      .q    (overrun_toggle_host)
  );

  always_ff @(posedge host_clk or negedge host_xing_rst_n) begin
    if (!host_xing_rst_n) begin
      overrun_toggle_seen <= 1'b0;
    end else begin
      overrun_toggle_seen <= overrun_toggle_host;
    end
  end

  assign overrun_event = overrun_toggle_host ^ overrun_toggle_seen;

  // The protection level is not decoded
  logic unused_pprot;
  assign unused_pprot = ^pprot;

`ifndef SYNTHESIS
  wr_status_spacing :
  assert property (@(posedge clk) disable iff (!chan_xing_rst_n) wr_status_valid |-> !wr_busy);

  srv_result_spacing :
  assert property (@(posedge clk) disable iff (!chan_xing_rst_n) srv_res_send |-> !srv_res_busy);

  // Results sent and presented, counted across the crossing
  logic     [1:0] srv_sent_count;
  logic     [1:0] srv_shown_count;
  srv_res_t       srv_last_sent;

  always_ff @(posedge clk or negedge chan_xing_rst_n) begin
    if (!chan_xing_rst_n) begin
      srv_sent_count <= '0;
      srv_last_sent  <= '0;
    end else if (srv_res_send) begin
      srv_sent_count <= srv_sent_count + 1'b1;
      srv_last_sent  <= srv_res;
    end
  end

  always_ff @(posedge host_clk or negedge host_xing_rst_n) begin
    if (!host_xing_rst_n) begin
      srv_shown_count <= '0;
    end else if (srv_event) begin
      srv_shown_count <= srv_shown_count + 1'b1;
    end
  end

  // Each result arrives once and in send order, because the next one is sent
  // only after the previous one has been taken
  srv_result_once :
  assert property (@(posedge host_clk) disable iff (!host_xing_rst_n || !chan_xing_rst_n)
    srv_event |-> (srv_shown_count + 2'd1 == srv_sent_count));

  srv_result_in_order :
  assert property (@(posedge host_clk) disable iff (!host_xing_rst_n || !chan_xing_rst_n)
    srv_event |-> (srv_data == srv_last_sent));
`endif

endmodule
