// Gate-level top with an RTL shadow

module dsg_top
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_BUILD
) (
    input logic clk,
    input logic rst_n,

    input  logic                                             adc_valid,
    input  logic [CFG.readers-1:0][CFG.lanes-1:0][ADC_W-1:0] adc_sample,
    output logic [    PHASE_W-1:0]                           fe_phase,
    output logic [CFG.readers-1:0][   GAIN_W-1:0]            fe_gain,
    output logic [CFG.readers-1:0][   POLE_W-1:0]            fe_pole,

    input logic read_gate,
    input logic write_gate,
    input logic servo_gate,

    output logic                                wd_valid,
    output logic [CFG.lanes-1:0]                wd_nrz,
    output logic [CFG.lanes-1:0][PRECOMP_W-1:0] wd_precomp,

    input logic host_clk,
    input logic host_rst_n,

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

    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [AXIS_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast,

    input  logic              s_axis_tvalid,
    output logic              s_axis_tready,
    input  logic [AXIS_W-1:0] s_axis_tdata,
    input  logic              s_axis_tlast,

    output logic irq,

    output logic            srv_valid,
    output dsg_srv_result_t srv_result
);

  localparam int unsigned LANES = CFG.lanes;

  // The testbench reads these internal signals, which the netlist no longer names,
  // so they are taken from the RTL shadow that runs beside it
  dsg_cap_req_t                                     cap_req;
  logic            [      LANES-1:0][       EQ_W:0] cap_sample;

  logic            [    PHASE_W-1:0]                rtl_fe_phase;
  logic            [CFG.readers-1:0][   GAIN_W-1:0] rtl_fe_gain;
  logic            [CFG.readers-1:0][   POLE_W-1:0] rtl_fe_pole;
  logic                                             rtl_wd_valid;
  logic            [      LANES-1:0]                rtl_wd_nrz;
  logic            [      LANES-1:0][PRECOMP_W-1:0] rtl_wd_precomp;
  logic                                             rtl_pready;
  logic            [           31:0]                rtl_prdata;
  logic                                             rtl_pslverr;
  logic                                             rtl_m_axis_tvalid;
  logic            [     AXIS_W-1:0]                rtl_m_axis_tdata;
  logic                                             rtl_m_axis_tlast;
  logic                                             rtl_s_axis_tready;
  logic                                             rtl_irq;
  logic                                             rtl_srv_valid;
  dsg_srv_result_t                                  rtl_srv_result;
  int                                               differences = 0;

  // Netlist under test
  dsg_top_gates u_gates (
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

  // RTL shadow on the same inputs
  dsg_top_rtl #(
      .CFG(CFG)
  ) u_rtl (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_sample   (adc_sample),
      .fe_phase     (rtl_fe_phase),
      .fe_gain      (rtl_fe_gain),
      .fe_pole      (rtl_fe_pole),
      .read_gate    (read_gate),
      .write_gate   (write_gate),
      .servo_gate   (servo_gate),
      .wd_valid     (rtl_wd_valid),
      .wd_nrz       (rtl_wd_nrz),
      .wd_precomp   (rtl_wd_precomp),
      .host_clk     (host_clk),
      .host_rst_n   (host_rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (rtl_pready),
      .prdata       (rtl_prdata),
      .pslverr      (rtl_pslverr),
      .m_axis_tvalid(rtl_m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (rtl_m_axis_tdata),
      .m_axis_tlast (rtl_m_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(rtl_s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .irq          (rtl_irq),
      .srv_valid    (rtl_srv_valid),
      .srv_result   (rtl_srv_result)
  );

  assign cap_req    = u_rtl.cap_req;
  assign cap_sample = u_rtl.cap_sample;

  // Give the harness's host-edge check the shadow's crossing reset, because a netlist need not
  // keep the name
  logic host_xing_rst_n;
  assign host_xing_rst_n = u_rtl.host_xing_rst_n;

  // Loop controls and the known levels of each eq output, under their names in the RTL
  if (1) begin : u_front
    dsg_loop_ctl_t loop_ctl;
    assign loop_ctl = u_rtl.u_front.loop_ctl;
    if (1) begin : u_eq
      logic [LANES-1:0] known;
      assign known = u_rtl.u_front.u_eq.known;
    end
  end

  // Flag an output where the netlist differs from a known RTL value
  function automatic void compare(input string name, input logic [255:0] gates,
                                  input logic [255:0] rtl);
    for (int i = 0; i < 256; i++) begin
      if (!$isunknown(rtl[i]) && gates[i] !== rtl[i]) begin
        differences++;
        if (differences <= 20) $error("shadow: %s differs, netlist %h, RTL %h", name, gates, rtl);
        return;
      end
    end
  endfunction

  // Compare the channel outputs out of reset
  always @(negedge clk) begin
    if (rst_n) begin
      compare("fe_phase", 256'(fe_phase), 256'(rtl_fe_phase));
      compare("fe_gain", 256'(fe_gain), 256'(rtl_fe_gain));
      compare("fe_pole", 256'(fe_pole), 256'(rtl_fe_pole));
      compare("wd_valid", 256'(wd_valid), 256'(rtl_wd_valid));
      compare("wd_nrz", 256'(wd_nrz), 256'(rtl_wd_nrz));
      compare("wd_precomp", 256'(wd_precomp), 256'(rtl_wd_precomp));
    end
  end

  // Compare the host outputs out of reset
  always @(negedge host_clk) begin
    if (host_rst_n) begin
      compare("pready", 256'(pready), 256'(rtl_pready));
      compare("prdata", 256'(prdata), 256'(rtl_prdata));
      compare("pslverr", 256'(pslverr), 256'(rtl_pslverr));
      compare("m_axis_tvalid", 256'(m_axis_tvalid), 256'(rtl_m_axis_tvalid));
      compare("m_axis_tdata", 256'(m_axis_tdata), 256'(rtl_m_axis_tdata));
      compare("m_axis_tlast", 256'(m_axis_tlast), 256'(rtl_m_axis_tlast));
      compare("s_axis_tready", 256'(s_axis_tready), 256'(rtl_s_axis_tready));
      compare("irq", 256'(irq), 256'(rtl_irq));
      compare("srv_valid", 256'(srv_valid), 256'(rtl_srv_valid));
      compare("srv_result", 256'(srv_result), 256'(rtl_srv_result));
    end
  end

  final begin
    $display("shadow: %0d output differences between the netlist and the RTL", differences);
  end

endmodule
