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
  localparam int unsigned READERS = CFG.readers;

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

  // Gate synchronizers
  logic read_gate_sync;
  logic write_gate_sync;
  logic servo_gate_sync;
  logic eq_read_gate;
  logic host_reset_seen;

  // Servo unit hand-over
  logic servo_idle;
  logic srv_hold;
  logic srv_res_send;
  logic srv_res_busy;
  dsg_srv_result_t srv_res;

  // Leave the servo stages high after a reset, like the servo unit's gate registers
  dsg_gate_sync #(
      .WIDTH(3),
      .RESET(3'b001)
  ) u_gate_sync (
      .clk  (clk),
      .rst_n(chan_rst_n),
      .d    ({read_gate, write_gate, servo_gate}),
      .q    ({read_gate_sync, write_gate_sync, servo_gate_sync})
  );

  // Give the equalizer the read gate as the sequencer's gate register holds it
  always_ff @(posedge clk or negedge chan_rst_n) begin
    if (!chan_rst_n) begin
      eq_read_gate <= 1'b1;
    end else begin
      eq_read_gate <= read_gate_sync;
    end
  end

  // The channel end of the crossings stays in reset until the host side is out of reset
  assign host_reset_seen = !chan_xing_rst_n;

  // Register file and zone table
  dsg_set_t       active_set;
  logic           set_load;
  logic           zone_busy;
  logic           read_idle;
  logic           write_idle;
  logic           overrun_pulse;
  logic           wr_status_valid;
  dsg_wr_status_t wr_status;
  logic           stat_valid;
  dsg_status_t    stat;
  dsg_rd_info_t   stat_rd_info;

  dsg_regs #(
      .CFG(CFG)
  ) u_regs (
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
      .stat_valid     (stat_valid),
      .stat           (stat),
      .stat_rd_info   (stat_rd_info),
      .clk            (clk),
      .rst_n          (chan_rst_n),
      .chan_xing_rst_n(chan_xing_rst_n),
      .chan_idle      (read_idle & write_idle & servo_idle),
      .set            (active_set),
      .set_load       (set_load),
      .zone_busy      (zone_busy),
      .overrun_pulse  (overrun_pulse),
      .wr_status_valid(wr_status_valid),
      .wr_status      (wr_status),
      .srv_res_send   (srv_res_send),
      .srv_res        (srv_res),
      .srv_res_busy   (srv_res_busy),
      .srv_valid      (srv_valid),
      .srv_result     (srv_result)
  );

  // Front end of each reader
  dsg_loop_ctl_t                                     loop_ctl;
  logic          [READERS-1:0]                       rd_dfe_valid;
  logic          [READERS-1:0][LANES-1:0][SMP_W-1:0] rd_dfe_sample;
  logic          [READERS-1:0][LANES-1:0]            rd_dfe_erasure;
  logic          [READERS-1:0]                       ta_active_rd;
  logic          [READERS-1:0]                       ta_erase_rd;
  dsg_corr_t     [READERS-1:0]                       rd_corr;
  logic                                              fallback_start;
  logic                                              fallback;
  logic                                              eq_valid;
  logic          [  LANES-1:0][ EQ_W-1:0]            eq_sample;
  logic          [  LANES-1:0][ EQ_W-1:0]            eq_level;
  logic          [  LANES-1:0][ERR_W-1:0]            eq_err;
  logic          [  LANES-1:0]                       eq_erasure;

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    dsg_tone_corr #(
        .CFG(CFG)
    ) u_tone_corr (
        .clk       (clk),
        .rst_n     (chan_rst_n),
        .adc_valid (adc_valid),
        .adc_sample(adc_sample[reader]),
        .corr      (rd_corr[reader])
    );

    dsg_dfe #(
        .CFG   (CFG),
        .READER(reader)
    ) u_dfe (
        .clk        (clk),
        .rst_n      (chan_rst_n),
        .set        (active_set),
        .set_load   (set_load),
        .loop_ctl   (loop_ctl),
        .srv_hold   (srv_hold),
        .fallback   (fallback),
        .adc_valid  (adc_valid),
        .adc_sample (adc_sample[reader]),
        .eq_valid   (eq_valid),
        .eq_err     (eq_err),
        .eq_erasure (eq_erasure),
        .dfe_valid  (rd_dfe_valid[reader]),
        .dfe_sample (rd_dfe_sample[reader]),
        .dfe_erasure(rd_dfe_erasure[reader]),
        .fe_pole    (fe_pole[reader]),
        .ta_active  (ta_active_rd[reader]),
        .ta_erase   (ta_erase_rd[reader])
    );
  end

  // Roles, fallback and reader status
  logic         ta_active;
  logic         ta_erase;
  dsg_rd_info_t rd_info;

  dsg_rd_ctl #(
      .CFG(CFG)
  ) u_rd_ctl (
      .clk           (clk),
      .rst_n         (chan_rst_n),
      .set           (active_set),
      .set_load      (set_load),
      .loop_ctl      (loop_ctl),
      .corr          (rd_corr),
      .ta_active_rd  (ta_active_rd),
      .ta_erase_rd   (ta_erase_rd),
      .fallback_start(fallback_start),
      .fallback      (fallback),
      .ta_active     (ta_active),
      .ta_erase      (ta_erase),
      .rd_info       (rd_info)
  );

  // Role selection after the front ends
  logic                              primary;
  dsg_corr_t                         corr;
  logic                              dfe_valid;
  logic      [ LANES-1:0][SMP_W-1:0] dfe_sample;
  logic      [ LANES-1:0]            dfe_erasure;
  logic      [ LANES-1:0][SMP_W-1:0] sec_sample;
  logic      [ LANES-1:0]            sec_erasure;
  logic      [GAIN_W-1:0]            gain;

  if (READERS > 1) begin : g_roles
    logic                         secondary;
    logic                         combine;
    logic [ LANES-1:0][SMP_W-1:0] delay_sample;
    logic [ LANES-1:0]            delay_erasure;
    logic [GAIN_W-1:0]            sec_gain;

    assign primary     = active_set.zone.primary;
    assign secondary   = !primary;
    assign corr        = rd_corr[primary];
    assign dfe_valid   = rd_dfe_valid[primary];
    assign dfe_sample  = rd_dfe_sample[primary];
    assign dfe_erasure = rd_dfe_erasure[primary];

    // Give each reader the gain code of its role
    always_comb begin
      for (int reader = 0; reader < READERS; reader++) begin
        fe_gain[reader] = (1'(reader) == primary) ? gain : sec_gain;
      end
    end

    // Secondary gain on its own undelayed samples
    dsg_agc_sec #(
        .CFG(CFG)
    ) u_agc_sec (
        .clk           (clk),
        .rst_n         (chan_rst_n),
        .set           (active_set),
        .set_load      (set_load),
        .loop_ctl      (loop_ctl),
        .ta_active     (ta_active),
        .srv_hold      (srv_hold),
        .corr          (rd_corr[secondary]),
        .fallback_start(fallback_start),
        .fallback      (fallback),
        .dfe_valid     (rd_dfe_valid[secondary]),
        .sec_sample    (rd_dfe_sample[secondary]),
        .sec_erasure   (rd_dfe_erasure[secondary]),
        .eq_valid      (eq_valid),
        .sec_gain      (sec_gain)
    );

    // Align the secondary's samples with the primary's
    dsg_rd_delay #(
        .CFG(CFG)
    ) u_rd_delay (
        .clk        (clk),
        .rst_n      (chan_rst_n),
        .set        (active_set),
        .valid      (rd_dfe_valid[secondary]),
        .sample_in  (rd_dfe_sample[secondary]),
        .erasure_in (rd_dfe_erasure[secondary]),
        .sample_out (delay_sample),
        .erasure_out(delay_erasure)
    );

    // Keep the secondary out of the sum unless it is combined
    assign combine     = active_set.zone.two_reader && !fallback;
    assign sec_sample  = combine ? delay_sample : '0;
    assign sec_erasure = combine ? delay_erasure : '0;
  end else begin : g_one_reader
    assign primary     = 1'b0;
    assign corr        = rd_corr[0];
    assign dfe_valid   = rd_dfe_valid[0];
    assign dfe_sample  = rd_dfe_sample[0];
    assign dfe_erasure = rd_dfe_erasure[0];
    assign fe_gain[0]  = gain;
    assign sec_sample  = '0;
    assign sec_erasure = '0;
  end

  // Equalizer and primary loops
  logic [LANES-1:0]           ref_valid;
  logic [LANES-1:0][EQ_W-1:0] ref_level;
  logic                       ref_preamble;

  dsg_eq #(
      .CFG(CFG)
  ) u_eq (
      .clk           (clk),
      .rst_n         (chan_rst_n),
      .set           (active_set),
      .set_load      (set_load),
      .loop_ctl      (loop_ctl),
      .fallback_start(fallback_start),
      .fallback      (fallback),
      .ta_active     (ta_active),
      .srv_hold      (srv_hold),
      .dfe_valid     (dfe_valid),
      .dfe_sample    (dfe_sample),
      .dfe_erasure   (dfe_erasure),
      .sec_sample    (sec_sample),
      .sec_erasure   (sec_erasure),
      .ta_erase      (ta_erase),
      .read_gate     (eq_read_gate),
      .ref_valid     (ref_valid),
      .ref_level     (ref_level),
      .ref_preamble  (ref_preamble),
      .eq_valid      (eq_valid),
      .eq_sample     (eq_sample),
      .eq_level      (eq_level),
      .eq_err        (eq_err),
      .eq_erasure    (eq_erasure)
  );

  dsg_tim #(
      .CFG(CFG)
  ) u_tim (
      .clk       (clk),
      .rst_n     (chan_rst_n),
      .set       (active_set),
      .set_load  (set_load),
      .loop_ctl  (loop_ctl),
      .ta_active (ta_active),
      .srv_hold  (srv_hold),
      .corr      (corr),
      .eq_valid  (eq_valid),
      .eq_sample (eq_sample),
      .eq_level  (eq_level),
      .eq_err    (eq_err),
      .eq_erasure(eq_erasure),
      .fe_phase  (fe_phase)
  );

  dsg_agc #(
      .CFG(CFG)
  ) u_agc (
      .clk       (clk),
      .rst_n     (chan_rst_n),
      .set       (active_set),
      .set_load  (set_load),
      .loop_ctl  (loop_ctl),
      .ta_active (ta_active),
      .srv_hold  (srv_hold),
      .corr      (corr),
      .eq_valid  (eq_valid),
      .eq_level  (eq_level),
      .eq_err    (eq_err),
      .eq_erasure(eq_erasure),
      .fe_gain   (gain)
  );

  // Read sequencer and framing
  dsg_cap_req_t                     cap_req;
  dsg_cap_rsp_t                     cap_rsp;
  logic         [LANES-1:0][EQ_W:0] cap_sample;

  dsg_acq #(
      .CFG(CFG)
  ) u_acq (
      .clk         (clk),
      .rst_n       (chan_rst_n),
      .set         (active_set),
      .read_gate   (read_gate_sync),
      .write_gate  (write_gate_sync),
      .zone_busy   (zone_busy),
      .srv_hold    (srv_hold),
      .corr        (corr),
      .rd_info     (rd_info),
      .fallback    (fallback),
      .eq_valid    (eq_valid),
      .eq_sample   (eq_sample),
      .eq_level    (eq_level),
      .eq_err      (eq_err),
      .eq_erasure  (eq_erasure),
      .loop_ctl    (loop_ctl),
      .ref_valid   (ref_valid),
      .ref_level   (ref_level),
      .ref_preamble(ref_preamble),
      .cap_req     (cap_req),
      .cap_sample  (cap_sample),
      .cap_rsp     (cap_rsp),
      .idle        (read_idle)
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
  // Servo and data sectors never overlap
  servo_no_read_loops :
  assert property (@(posedge clk) disable iff (!chan_rst_n) srv_hold |-> !loop_ctl.gate);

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

  // Roles move only with a set load
  role_with_set_load :
  assert property (@(posedge clk) disable iff (!chan_rst_n) !set_load |-> $stable(primary));

  primary_gain_on_primary :
  assert property (@(posedge clk) disable iff (!chan_rst_n) fe_gain[primary] == gain);

  primary_samples_to_servo :
  assert property (@(posedge clk) disable iff (!chan_rst_n) dfe_sample == rd_dfe_sample[primary]);

  secondary_out_of_sum :
  assert property (@(posedge clk) disable iff (!chan_rst_n)
    (!active_set.zone.two_reader || fallback) |-> (sec_sample == '0) && (sec_erasure == '0));

  equalizer_gate_matches :
  assert property (@(posedge clk) disable iff (!chan_rst_n) eq_read_gate == u_acq.read_gate_reg);
`endif

endmodule
