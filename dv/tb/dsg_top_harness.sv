// Top-level harness

module dsg_top_harness
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
#(
    parameter dsg_cfg_t    CFG              = DSG_BUILD,
    parameter int unsigned FE_MODELS        = 1,
    parameter bit          WRITE_SOURCE     = 1'b1,
    parameter int unsigned SINK_READY_PCT   = 80,
    parameter int unsigned SINK_SEED        = 1,
    parameter int unsigned SOURCE_VALID_PCT = 80,
    parameter int unsigned SOURCE_SEED      = 1
) (
    // Clocks and resets
    input logic clk,
    input logic rst_n,
    input logic host_clk,
    input logic host_rst_n,

    // Gates
    input logic read_gate,
    input logic write_gate,
    input logic servo_gate,

    // Front-end models, one per reader
    input  logic [  FE_MODELS-1:0]                           fe_start,
    input  int                                               phase_offset,
    output logic [    PHASE_W-1:0]                           fe_phase,
    output logic [CFG.readers-1:0][   GAIN_W-1:0]            fe_gain,
    output logic [CFG.readers-1:0][   POLE_W-1:0]            fe_pole,
    output logic                                             fe_playing,
    output int                                               fe_word,
    output logic                                             adc_valid,
    output logic [CFG.readers-1:0][CFG.lanes-1:0][ADC_W-1:0] adc_sample,

    // Write driver
    output logic                                wd_valid,
    output logic [CFG.lanes-1:0]                wd_nrz,
    output logic [CFG.lanes-1:0][PRECOMP_W-1:0] wd_precomp,

    // APB4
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

    // Read stream and its checker
    output logic                     m_axis_tvalid,
    output logic                     m_axis_tready,
    output logic        [AXIS_W-1:0] m_axis_tdata,
    output logic                     m_axis_tlast,
    input  logic                     sink_stall,
    output int unsigned              sink_records,
    output int unsigned              sink_errors,
    output logic                     sink_all_seen,

    // Write stream, from the source model or from the testbench
    output logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    output logic        [AXIS_W-1:0] s_axis_tdata,
    output logic                     s_axis_tlast,
    input  logic                     drive_tvalid,
    input  logic        [AXIS_W-1:0] drive_tdata,
    input  logic                     drive_tlast,
    input  logic                     source_enable,
    input  logic                     source_hold,
    input  logic                     source_rst_n,
    output int unsigned              source_sent,
    output int unsigned              source_dropped,
    output logic                     source_in_sector,
    output logic                     source_all_sent,
    output int unsigned              source_errors,

    output logic irq,

    // Servo result
    output logic            srv_valid,
    output dsg_srv_result_t srv_result,

    // Host-domain changes between host clock edges
    output int unsigned edge_errors
);

  localparam int unsigned READERS = CFG.readers;

  // Shift of the second reader's copy of a one-reader waveform: five clocks and a fraction
  localparam int FOLLOW_SHIFT = 5 * 128 * CFG.lanes + 77;
  localparam int FOLLOW_NOISE = 2;

  logic [FE_MODELS-1:0]                                        fe_valid;
  logic [FE_MODELS-1:0][READERS-1:0][CFG.lanes-1:0][ADC_W-1:0] fe_sample;
  logic [FE_MODELS-1:0]                                        fe_model_playing;
  int                                                          fe_model_word    [FE_MODELS];
  int                                                          selected;

  dsg_top #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_sample   (adc_sample),
      .fe_phase     (fe_phase),
      .fe_gain      (fe_gain),
      .fe_pole      (fe_pole),
      .read_gate    (read_gate),
      .write_gate   (write_gate),
      .servo_gate   (servo_gate),
      .wd_valid     (wd_valid),
      .wd_nrz       (wd_nrz),
      .wd_precomp   (wd_precomp),
      .host_clk     (host_clk),
      .host_rst_n   (host_rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .irq          (irq),
      .srv_valid    (srv_valid),
      .srv_result   (srv_result)
  );

  // Check that the host side moves only on host clock edges
  logic host_xing_rst_n;
  assign host_xing_rst_n = u_dut.host_xing_rst_n;

  dsg_host_edge_check u_edge_check (
      .host_clk       (host_clk),
      .host_rst_n     (host_rst_n),
      .rst_n          (rst_n),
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
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tlast   (m_axis_tlast),
      .s_axis_tready  (s_axis_tready),
      .irq            (irq),
      .srv_valid      (srv_valid),
      .srv_result     (srv_result),
      .host_xing_rst_n(host_xing_rst_n),
      .errors         (edge_errors)
  );

  // Keep every front-end model at its default depth, because a smaller depth cut the waveform at
  // 2^22 words in the simulator. Reader 0's model keeps the name u_fe.
  for (genvar k = 0; k < FE_MODELS; k++) begin : g_fe
    dsg_fe_model #(
        .LANES(CFG.lanes)
    ) u_fe (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       (fe_start[k]),
        .phase_offset(phase_offset),
        .fe_phase    (fe_phase),
        .fe_gain     (fe_gain[0]),
        .fe_pole     (fe_pole[0]),
        .adc_valid   (fe_valid[k]),
        .adc_sample  (fe_sample[k][0]),
        .playing     (fe_model_playing[k]),
        .word        (fe_model_word[k])
    );

    // The second reader plays its own waveform when one is loaded for the play, and otherwise
    // reader 0's waveform a few clocks ahead with noise, so that a one-reader read sees a live
    // bus there. The block exists in both builds, so that a testbench names it in both.
    if (1) begin : g_second
      int                              second_offset = 0;
      int                              second_noise = 0;
      int                              loads_seen = 0;
      int                              copied_loads = 0;
      logic                            follow = 1'b1;
      logic [CFG.lanes-1:0][ADC_W-1:0] sample;

      dsg_fe_model #(
          .LANES     (CFG.lanes),
          .WAVE_WORDS((READERS > 1) ? (1 << 24) : 2),
          .NOISE_SEED(32'h2468_ace1 + k)
      ) u_fe (
          .clk         (clk),
          .rst_n       (rst_n),
          .start       (fe_start[k]),
          .phase_offset(follow ? phase_offset + FOLLOW_SHIFT : second_offset),
          .fe_phase    (fe_phase),
          .fe_gain     (fe_gain[READERS-1]),
          .fe_pole     (fe_pole[READERS-1]),
          .adc_valid   (),
          .adc_sample  (sample),
          .playing     (),
          .word        ()
      );

      // Decide at the start request, half a clock before the models take it
      /* verilator lint_off BLKSEQ */
      always @(posedge fe_start[k]) begin
        if (u_fe.loads != loads_seen) begin
          loads_seen     = u_fe.loads;
          follow         = 1'b0;
          u_fe.noise_amp = second_noise;
        end else begin
          follow         = 1'b1;
          u_fe.noise_amp = FOLLOW_NOISE;
          if (READERS > 1 && g_fe[k].u_fe.loads != copied_loads) begin
            for (int i = 0; i < g_fe[k].u_fe.wave_words; i++) u_fe.wave[i] = g_fe[k].u_fe.wave[i];
            u_fe.wave_words = g_fe[k].u_fe.wave_words;
            copied_loads    = g_fe[k].u_fe.loads;
            $display("harness: reader 1 plays reader 0's waveform %0d phase steps ahead, noise %0d",
                     FOLLOW_SHIFT, FOLLOW_NOISE);
          end
        end
      end
      /* verilator lint_on BLKSEQ */
    end

    if (READERS > 1) begin : g_bus
      assign fe_sample[k][1] = g_second.sample;
    end
  end

  // Follow the model that was started last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selected <= 0;
    end else begin
      for (int k = 0; k < int'(FE_MODELS); k++) if (fe_start[k]) selected <= k;
    end
  end

  assign adc_valid  = fe_valid[selected];
  assign adc_sample = fe_sample[selected];
  assign fe_playing = fe_model_playing[selected];
  assign fe_word    = fe_model_word[selected];

  dsg_axis_sink #(
      .READY_PCT(SINK_READY_PCT),
      .SEED     (SINK_SEED)
  ) u_sink (
      .clk            (host_clk),
      .rst_n          (host_rst_n),
      .tvalid         (m_axis_tvalid),
      .tready         (m_axis_tready),
      .tdata          (m_axis_tdata),
      .tlast          (m_axis_tlast),
      .stall          (sink_stall),
      .records_checked(sink_records),
      .errors         (sink_errors),
      .all_seen       (sink_all_seen)
  );

  // Take the write stream from the source model or from the testbench
  if (WRITE_SOURCE) begin : g_source
    dsg_axis_source #(
        .VALID_PCT(SOURCE_VALID_PCT),
        .SEED     (SOURCE_SEED)
    ) u_source (
        .clk            (host_clk),
        .rst_n          (source_rst_n),
        .tvalid         (s_axis_tvalid),
        .tready         (s_axis_tready),
        .tdata          (s_axis_tdata),
        .tlast          (s_axis_tlast),
        .enable         (source_enable),
        .hold           (source_hold),
        .sectors_sent   (source_sent),
        .sectors_dropped(source_dropped),
        .in_sector      (source_in_sector),
        .all_sent       (source_all_sent),
        .errors         (source_errors)
    );
  end else begin : g_drive
    assign s_axis_tvalid    = drive_tvalid;
    assign s_axis_tdata     = drive_tdata;
    assign s_axis_tlast     = drive_tlast;
    assign source_sent      = 0;
    assign source_dropped   = 0;
    assign source_in_sector = 1'b0;
    assign source_all_sent  = 1'b0;
    assign source_errors    = 0;
  end

endmodule
