// Read front end and register file

module dsg_front
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    // Channel clock, reset and crossing reset
    input logic clk,
    input logic rst_n,
    input logic chan_xing_rst_n,

    // Analog front end
    input  logic                                             adc_valid,
    input  logic [CFG.readers-1:0][CFG.lanes-1:0][ADC_W-1:0] adc_sample,
    output logic [    PHASE_W-1:0]                           fe_phase,
    output logic [CFG.readers-1:0][   GAIN_W-1:0]            fe_gain,
    output logic [CFG.readers-1:0][   POLE_W-1:0]            fe_pole,

    // Gates at the pins and after the synchronizer
    input  logic read_gate,
    input  logic write_gate,
    input  logic servo_gate,
    output logic read_gate_sync,
    output logic write_gate_sync,
    output logic servo_gate_sync,

    // Host clock, resets and APB4 slave
    input  logic                  host_clk,
    input  logic                  host_rst_n,
    input  logic                  host_xing_rst_n,
    input  logic                  host_chan_reset,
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
    output logic                  irq,

    // Active zone set
    output dsg_set_t active_set,
    output logic     set_load,
    output logic     zone_busy,

    // Status of the other units
    input logic           write_idle,
    input logic           servo_idle,
    input logic           overrun_pulse,
    input logic           wr_status_valid,
    input dsg_wr_status_t wr_status,
    input logic           stat_valid,
    input dsg_status_t    stat,
    input dsg_rd_info_t   stat_rd_info,

    // Servo unit
    input  logic                                       srv_hold,
    input  logic                                       srv_res_send,
    input  dsg_srv_result_t                            srv_res,
    output logic                                       srv_res_busy,
    output logic                                       srv_valid,
    output dsg_srv_result_t                            srv_result,
    output logic                                       primary,
    output logic                                       dfe_valid,
    output logic            [CFG.lanes-1:0][SMP_W-1:0] dfe_sample,

    // Capture into the sector buffer
    output dsg_cap_req_t                         cap_req,
    output logic         [CFG.lanes-1:0][EQ_W:0] cap_sample,
    input  dsg_cap_rsp_t                         cap_rsp,
    output logic                                 read_idle
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned READERS = CFG.readers;

  // Equalizer's copy of the read gate
  logic eq_read_gate;

  // Leave the servo stages high after a reset, like the servo unit's gate registers
  dsg_gate_sync #(
      .WIDTH(3),
      .RESET(3'b001)
  ) u_gate_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({read_gate, write_gate, servo_gate}),
      .q    ({read_gate_sync, write_gate_sync, servo_gate_sync})
  );

  // Give the equalizer the read gate as the sequencer's gate register holds it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_read_gate <= 1'b1;
    end else begin
      eq_read_gate <= read_gate_sync;
    end
  end

  // Register file and zone table
  dsg_regs #(
      .CFG(CFG)
  ) u_regs (
      .host_clk       (host_clk),
      .host_rst_n     (host_rst_n),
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
      .rst_n          (rst_n),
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
        .rst_n     (rst_n),
        .adc_valid (adc_valid),
        .adc_sample(adc_sample[reader]),
        .corr      (rd_corr[reader])
    );

    dsg_dfe #(
        .CFG   (CFG),
        .READER(reader)
    ) u_dfe (
        .clk        (clk),
        .rst_n      (rst_n),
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
      .rst_n         (rst_n),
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
  dsg_corr_t                         corr;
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
        .rst_n         (rst_n),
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
        .rst_n      (rst_n),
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
      .rst_n         (rst_n),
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
      .rst_n     (rst_n),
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
      .rst_n     (rst_n),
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
  dsg_acq #(
      .CFG(CFG)
  ) u_acq (
      .clk         (clk),
      .rst_n       (rst_n),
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

`ifndef SYNTHESIS
  // Servo wedges and data sectors never overlap
  servo_no_read_loops :
  assert property (@(posedge clk) disable iff (!rst_n) srv_hold |-> !loop_ctl.gate);

  // Roles move only with a set load
  role_with_set_load :
  assert property (@(posedge clk) disable iff (!rst_n) !set_load |-> $stable(primary));

  primary_gain_on_primary :
  assert property (@(posedge clk) disable iff (!rst_n) fe_gain[primary] == gain);

  primary_samples_to_servo :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_sample == rd_dfe_sample[primary]);

  secondary_out_of_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!active_set.zone.two_reader || fallback) |-> (sec_sample == '0) && (sec_erasure == '0));

  equalizer_gate_matches :
  assert property (@(posedge clk) disable iff (!rst_n) eq_read_gate == u_acq.read_gate_reg);
`endif

endmodule
