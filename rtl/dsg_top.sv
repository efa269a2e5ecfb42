// Read/write channel top level

module dsg_top
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_BUILD
) (
    // Channel clock and reset
    input logic clk,
    input logic rst_n,

    // Analog front end
    input  logic                                             adc_valid,
    input  logic [CFG.readers-1:0][CFG.lanes-1:0][ADC_W-1:0] adc_sample,
    output logic [    PHASE_W-1:0]                           fe_phase,
    output logic [CFG.readers-1:0][   GAIN_W-1:0]            fe_gain,
    output logic [CFG.readers-1:0][   POLE_W-1:0]            fe_pole,

    // Gates
    input logic read_gate,
    input logic write_gate,
    input logic servo_gate,

    // Write driver
    output logic                                wd_valid,
    output logic [CFG.lanes-1:0]                wd_nrz,
    output logic [CFG.lanes-1:0][PRECOMP_W-1:0] wd_precomp,

    // Host clock and reset
    input logic host_clk,
    input logic host_rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [          31:0] prdata,
    output logic                  pslverr,

    // Read data stream
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [AXIS_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast,

    // Write data stream
    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic [AXIS_W-1:0] s_axis_tdata,
    input  logic              s_axis_tlast,

    // Interrupt
    output logic irq,

    // Servo result
    output logic            srv_valid,
    output dsg_srv_result_t srv_result
);

  localparam int unsigned LANES = CFG.lanes;

  // Resets and crossing state
  logic chan_rst_n;
  logic host_core_rst_n;
  logic chan_xing_rst_n;
  logic host_xing_rst_n;
  logic host_chan_reset;

  dsg_reset_bridge u_reset_bridge (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_clk       (host_clk),
      .host_rst_n     (host_rst_n),
      .chan_rst_n     (chan_rst_n),
      .host_core_rst_n(host_core_rst_n),
      .chan_xing_rst_n(chan_xing_rst_n),
      .host_xing_rst_n(host_xing_rst_n),
      .host_chan_reset(host_chan_reset)
  );

  // Synchronized gates
  logic read_gate_sync;
  logic write_gate_sync;
  logic servo_gate_sync;
  logic host_reset_seen;

  // Servo unit hand-over
  logic servo_idle;
  logic srv_hold;
  logic srv_res_send;
  logic srv_res_busy;
  dsg_srv_result_t srv_res;

  // The channel end of the crossings stays in reset until the host side is out of reset
  assign host_reset_seen = !chan_xing_rst_n;

  // Read front end and register file
  dsg_set_t                              active_set;
  logic                                  set_load;
  logic                                  zone_busy;
  logic                                  read_idle;
  logic                                  write_idle;
  logic                                  overrun_pulse;
  logic                                  wr_status_valid;
  dsg_wr_status_t                        wr_status;
  logic                                  stat_valid;
  dsg_status_t                           stat;
  dsg_rd_info_t                          stat_rd_info;
  logic                                  primary;
  logic                                  dfe_valid;
  logic           [LANES-1:0][SMP_W-1:0] dfe_sample;
  dsg_cap_req_t                          cap_req;
  dsg_cap_rsp_t                          cap_rsp;
  logic           [LANES-1:0][   EQ_W:0] cap_sample;

  dsg_front #(
      .CFG(CFG)
  ) u_front (
      .clk            (clk),
      .rst_n          (chan_rst_n),
      .chan_xing_rst_n(chan_xing_rst_n),
      .adc_valid      (adc_valid),
      .adc_sample     (adc_sample),
      .fe_phase       (fe_phase),
      .fe_gain        (fe_gain),
      .fe_pole        (fe_pole),
      .read_gate      (read_gate),
      .write_gate     (write_gate),
      .servo_gate     (servo_gate),
      .read_gate_sync (read_gate_sync),
      .write_gate_sync(write_gate_sync),
      .servo_gate_sync(servo_gate_sync),
      .host_clk       (host_clk),
      .host_rst_n     (host_core_rst_n),
      .host_xing_rst_n(host_xing_rst_n),
      .host_chan_reset(host_chan_reset),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .irq            (irq),
      .active_set     (active_set),
      .set_load       (set_load),
      .zone_busy      (zone_busy),
      .write_idle     (write_idle),
      .servo_idle     (servo_idle),
      .overrun_pulse  (overrun_pulse),
      .wr_status_valid(wr_status_valid),
      .wr_status      (wr_status),
      .stat_valid     (stat_valid),
      .stat           (stat),
      .stat_rd_info   (stat_rd_info),
      .srv_hold       (srv_hold),
      .srv_res_send   (srv_res_send),
      .srv_res        (srv_res),
      .srv_res_busy   (srv_res_busy),
      .srv_valid      (srv_valid),
      .srv_result     (srv_result),
      .primary        (primary),
      .dfe_valid      (dfe_valid),
      .dfe_sample     (dfe_sample),
      .cap_req        (cap_req),
      .cap_sample     (cap_sample),
      .cap_rsp        (cap_rsp),
      .read_idle      (read_idle)
  );


  // Sector buffer and scheduler
  dsg_det_req_t                  det_req;
  dsg_det_rsp_t                  det_rsp;
  dsg_smp_rd_t                   det_smp_rd;
  logic         [SMP_WORD_W-1:0] det_smp_data;
  dsg_llr_rd_t                   det_ext_rd;
  logic         [LLR_WORD_W-1:0] det_ext_data;
  dsg_llr_wr_t                   det_chn_wr;
  dsg_dec_req_t                  dec_req;
  dsg_dec_rsp_t                  dec_rsp;
  dsg_llr_rd_t                   dec_chn_rd;
  logic         [LLR_WORD_W-1:0] dec_chn_data;
  dsg_llr_wr_t                   dec_ext_wr;
  dsg_res_wr_t                   dec_res_wr;
  logic                          rec_valid;
  dsg_rec_t                      rec;
  logic                          rec_ready;
  logic                          rec_take;
  logic                          rec_release;
  dsg_res_rd_t                   fmt_res_rd;
  logic         [RES_WORD_W-1:0] fmt_res_data;

  dsg_sbuf #(
      .CFG(CFG)
  ) u_sbuf (
      .clk          (clk),
      .rst_n        (chan_rst_n),
      .set          (active_set),
      .set_load     (set_load),
      .cap_req      (cap_req),
      .cap_sample   (cap_sample),
      .cap_rsp      (cap_rsp),
      .det_req      (det_req),
      .det_rsp      (det_rsp),
      .det_smp_rd   (det_smp_rd),
      .det_smp_data (det_smp_data),
      .det_ext_rd   (det_ext_rd),
      .det_ext_data (det_ext_data),
      .det_chn_wr   (det_chn_wr),
      .dec_req      (dec_req),
      .dec_rsp      (dec_rsp),
      .dec_chn_rd   (dec_chn_rd),
      .dec_chn_data (dec_chn_data),
      .dec_ext_wr   (dec_ext_wr),
      .dec_res_wr   (dec_res_wr),
      .rec_valid    (rec_valid),
      .rec          (rec),
      .rec_take     (rec_take),
      .rec_release  (rec_release),
      .res_rd       (fmt_res_rd),
      .res_data     (fmt_res_data),
      .overrun_pulse(overrun_pulse)
  );

  // Detector
  dsg_det #(
      .CFG(CFG)
  ) u_det (
      .clk     (clk),
      .rst_n   (chan_rst_n),
      .req     (det_req),
      .rsp     (det_rsp),
      .smp_rd  (det_smp_rd),
      .smp_data(det_smp_data),
      .ext_rd  (det_ext_rd),
      .ext_data(det_ext_data),
      .chn_wr  (det_chn_wr)
  );

  // Decoder
  dsg_ldpc #(
      .CFG(CFG)
  ) u_ldpc (
      .clk     (clk),
      .rst_n   (chan_rst_n),
      .req     (dec_req),
      .rsp     (dec_rsp),
      .chn_rd  (dec_chn_rd),
      .chn_data(dec_chn_data),
      .ext_wr  (dec_ext_wr),
      .res_wr  (dec_res_wr)
  );

  // Take a record when the formatter is ready and the buffer offers one
  assign rec_take = rec_ready & rec_valid;

  // Output formatter and read stream
  dsg_fmt #(
      .CFG(CFG)
  ) u_fmt (
      .clk            (clk),
      .rst_n          (chan_rst_n),
      .chan_xing_rst_n(chan_xing_rst_n),
      .rec_valid      (rec_valid),
      .rec            (rec),
      .rec_ready      (rec_ready),
      .rec_release    (rec_release),
      .res_rd         (fmt_res_rd),
      .res_data       (fmt_res_data),
      .host_clk       (host_clk),
      .host_rst_n     (host_core_rst_n),
      .host_xing_rst_n(host_xing_rst_n),
      .host_chan_reset(host_chan_reset),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tlast   (m_axis_tlast),
      .stat_valid     (stat_valid),
      .stat           (stat),
      .stat_rd_info   (stat_rd_info)
  );

  // Write path
  dsg_wr #(
      .CFG(CFG)
  ) u_wr (
      .clk            (clk),
      .rst_n          (chan_rst_n),
      .chan_xing_rst_n(chan_xing_rst_n),
      .set            (active_set),
      .write_gate     (write_gate_sync),
      .read_gate      (read_gate_sync),
      .zone_busy      (zone_busy),
      .srv_hold       (srv_hold),
      .wd_valid       (wd_valid),
      .wd_nrz         (wd_nrz),
      .wd_precomp     (wd_precomp),
      .idle           (write_idle),
      .status_valid   (wr_status_valid),
      .status         (wr_status),
      .host_clk       (host_clk),
      .host_rst_n     (host_core_rst_n),
      .host_xing_rst_n(host_xing_rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tlast   (s_axis_tlast)
  );

  // Servo demodulator
  dsg_srv #(
      .CFG(CFG)
  ) u_srv (
      .clk          (clk),
      .rst_n        (chan_rst_n),
      .fmt          (active_set.glb.srv),
      .step         (active_set.glb.srv_step),
      .set_valid    (active_set.valid),
      .srv_gate     (servo_gate_sync),
      .host_in_reset(host_reset_seen),
      .acq_idle     (read_idle),
      .wr_idle      (write_idle),
      .dfe_sample   (dfe_sample),
      .dfe_valid    (dfe_valid),
      .reader       (primary),
      .srv_hold     (srv_hold),
      .srv_idle     (servo_idle),
      .res_send     (srv_res_send),
      .res          (srv_res),
      .res_busy     (srv_res_busy)
  );

`ifndef SYNTHESIS
  servo_taken_between_sectors :
  assert property (@(posedge clk) disable iff (!chan_rst_n) $rose(
      srv_hold
  ) |-> $past(
      read_idle && write_idle
  ));

  servo_gate_after_load :
  assert property (@(posedge clk) disable iff (!chan_rst_n) srv_hold |-> active_set.valid);

  // Servo gate seen low by the synchronizer since the crossings were released
  logic servo_fell;

  always_ff @(posedge clk or negedge chan_rst_n) begin
    if (!chan_rst_n) begin
      servo_fell <= 1'b0;
    end else begin
      servo_fell <= chan_xing_rst_n && (servo_fell || !servo_gate_sync);
    end
  end

  // A servo gate that is high at a reset's end is taken only after it falls
  servo_rise_after_fall :
  assert property (@(posedge clk) disable iff (!chan_rst_n) u_srv.rise |-> $past(servo_fell));

  servo_result_after_fall :
  assert property (@(posedge clk) disable iff (!chan_rst_n) srv_res_send |-> servo_fell);

  // Idle registers follow the synchronized gates of the clock before
  read_idle_after_gate :
  assert property (@(posedge clk) disable iff (!chan_rst_n) read_idle |-> !$past(read_gate_sync));

  write_idle_after_gate :
  assert property (@(posedge clk) disable iff (!chan_rst_n) write_idle |-> !$past(write_gate_sync));

  servo_idle_after_gate :
  assert property (@(posedge clk) disable iff (!chan_rst_n) servo_idle |-> !$past(servo_gate_sync));
`endif

endmodule
