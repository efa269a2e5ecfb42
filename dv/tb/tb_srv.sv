// Servo demodulator unit testbench

module tb_srv;
  import dsg_pkg::*;
  import dsg_srv_pkg::*;

`ifdef DSG_SMALL_BUILD
  localparam dsg_cfg_t CFG = DSG_SMALL;
  localparam string BUILD = "small";
`else
  localparam dsg_cfg_t CFG = DSG_LARGE;
  localparam string BUILD = "large";
`endif
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned SAMPLE_W = 8;
  localparam int unsigned RESULT_W = $bits(dsg_srv_result_t);
  localparam int unsigned FMT_FIELDS = 16;
  localparam int unsigned WATCHDOG_CLOCKS = 2_000_000;
  localparam int unsigned CASE_CLOCKS_MAX = 200_000;
  localparam int unsigned REPORT_LIMIT = 20;

  // Bits of a vector line's inputs and expected outputs
  localparam int unsigned IN_RST_N = 0;
  localparam int unsigned IN_GATE = 1;
  localparam int unsigned IN_SET_VALID = 2;
  localparam int unsigned IN_ACQ_IDLE = 3;
  localparam int unsigned IN_WR_IDLE = 4;
  localparam int unsigned IN_DFE_VALID = 5;
  localparam int unsigned IN_RES_BUSY = 6;
  localparam int unsigned IN_HOST_IN_RESET = 7;
  localparam int unsigned OUT_HOLD = 0;
  localparam int unsigned OUT_IDLE = 1;
  localparam int unsigned OUT_SEND = 2;

  // Clock and watchdog
  logic        clk;
  int unsigned clocks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("tb_srv: watchdog expired after %0d clocks", clocks);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Servo gate synchronizer and unit under test
  logic                                           rst_n;
  dsg_srv_fmt_t                                   fmt;
  logic            [SRV_STEP_W-1:0]               step;
  logic                                           set_valid;
  logic                                           servo_gate;
  logic                                           srv_gate;
  logic                                           host_in_reset;
  logic                                           acq_idle;
  logic                                           wr_idle;
  logic            [     LANES-1:0][SAMPLE_W-1:0] dfe_sample;
  logic                                           dfe_valid;
  logic                                           srv_hold;
  logic                                           srv_idle;
  logic                                           res_send;
  dsg_srv_result_t                                res;
  logic                                           res_busy;

  dsg_gate_sync #(
      .WIDTH(1),
      .RESET(1'b1)
  ) u_gate_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (servo_gate),
      .q    (srv_gate)
  );

  dsg_srv #(
      .CFG(CFG)
  ) u_srv (
      .clk          (clk),
      .rst_n        (rst_n),
      .fmt          (fmt),
      .step         (step),
      .set_valid    (set_valid),
      .srv_gate     (srv_gate),
      .host_in_reset(host_in_reset),
      .acq_idle     (acq_idle),
      .wr_idle      (wr_idle),
      .dfe_sample   (dfe_sample),
      .dfe_valid    (dfe_valid),
      .reader       (1'b0),
      .srv_hold     (srv_hold),
      .srv_idle     (srv_idle),
      .res_send     (res_send),
      .res          (res),
      .res_busy     (res_busy)
  );

  int errors;
  int case_errors;
  int cases;
  int total_clocks;
  int total_results;

  task automatic fail(input string what);
    errors++;
    case_errors++;
    if (errors <= REPORT_LIMIT) $display("tb_srv: mismatch at %0t: %s", $time, what);
  endtask

  // Rules that hold in every clock
  a_send_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) res_send |-> !res_busy)
  else fail("res_send while res_busy");

  a_idle_not_hold :
  assert property (@(posedge clk) disable iff (!rst_n) srv_hold |-> !srv_idle)
  else fail("srv_idle with srv_hold");

  function automatic string show(input dsg_srv_result_t value);
    return $sformatf(
        "status %0d valid %02h sam_pos %0d track %0d wedge %0d bursts %0d %0d %0d %0d amp %0d",
        value.status,
        value.valid,
        value.sam_pos,
        value.track,
        value.wedge,
        value.burst[0],
        value.burst[1],
        value.burst[2],
        value.burst[3],
        value.amp
    );
  endfunction

  // Drive the inputs of one vector line
  task automatic drive(input logic [7:0] inputs, input logic [LANES*SAMPLE_W-1:0] samples);
    rst_n = inputs[IN_RST_N];
    servo_gate = inputs[IN_GATE];
    host_in_reset = inputs[IN_HOST_IN_RESET];
    set_valid = inputs[IN_SET_VALID];
    acq_idle = inputs[IN_ACQ_IDLE];
    wr_idle = inputs[IN_WR_IDLE];
    dfe_valid = inputs[IN_DFE_VALID];
    res_busy = inputs[IN_RES_BUSY];
    dfe_sample = samples;
  endtask

  // Compare the outputs of one clock with the model
  task automatic compare(input string label, input int clock, input logic [3:0] expected,
                         input logic [RESULT_W-1:0] expected_res);
    if (srv_hold !== expected[OUT_HOLD]) begin
      fail($sformatf(
           "%s clock %0d: srv_hold %b, expected %b", label, clock, srv_hold, expected[OUT_HOLD]));
    end
    if (srv_idle !== expected[OUT_IDLE]) begin
      fail($sformatf(
           "%s clock %0d: srv_idle %b, expected %b", label, clock, srv_idle, expected[OUT_IDLE]));
    end
    if (res_send !== expected[OUT_SEND]) begin
      fail($sformatf(
           "%s clock %0d: res_send %b, expected %b", label, clock, res_send, expected[OUT_SEND]));
    end
    if (expected[OUT_SEND] && res !== expected_res) begin
      fail($sformatf("%s clock %0d: result %s", label, clock, show(res)));
      if (errors <= REPORT_LIMIT) $display("tb_srv:   expected %s", show(expected_res));
    end
  endtask

  // Play one case of the vector file
  task automatic play_case(input int fd, input string label, input int case_clocks,
                           input int case_results);
    string word;
    int count;
    int values[FMT_FIELDS];
    logic [SRV_TEMPLATE_LEN*SRV_TEMPLATE_W-1:0] template_bits;
    int sent;
    count = $fscanf(fd, "%s", word);
    for (int f = 0; f < int'(FMT_FIELDS); f++) count += $fscanf(fd, "%d", values[f]);
    if (count != FMT_FIELDS + 1 || word != "fmt") begin
      fail({label, ": bad fmt line"});
      return;
    end
    count = $fscanf(fd, "%s %h", word, template_bits);
    if (count != 2 || word != "tpl") begin
      fail({label, ": bad tpl line"});
      return;
    end

    // Format and step of the case
    fmt = '0;
    fmt.pre_len = 9'(values[0]);
    fmt.settle = 6'(values[1]);
    fmt.dft_len = 7'(values[2]);
    fmt.sam = SRV_SAM_MAX'(values[3]);
    fmt.sam_len = 5'(values[4]);
    fmt.sam_window = 4'(values[5]);
    fmt.sam_tol = 2'(values[6]);
    fmt.track_bits = 5'(values[7]);
    fmt.wedge_bits = 4'(values[8]);
    fmt.burst_len = 7'(values[9]);
    fmt.burst_gap = 5'(values[10]);
    fmt.burst_edge = 3'(values[11]);
    fmt.phase_ofs = SRV_ANGLE_W'(values[12]);
    fmt.gain = 8'(values[13]);
    fmt.weak_frac = SRV_WEAK_W'(values[14]);
    fmt.template_table = template_bits;
    step = SRV_STEP_W'(values[15]);

    sent = 0;
    case_errors = 0;
    for (int clock = 0; clock < case_clocks; clock++) begin
      logic [7:0] inputs;
      logic [LANES*SAMPLE_W-1:0] samples;
      logic [3:0] expected;
      logic [RESULT_W-1:0] expected_res;
      count = $fscanf(fd, "%h %h %h", inputs, samples, expected);
      if (count != 3) begin
        fail($sformatf("%s: bad line for clock %0d", label, clock));
        return;
      end
      expected_res = '0;
      if (expected[OUT_SEND] && $fscanf(fd, "%h", expected_res) != 1) begin
        fail($sformatf("%s: no result on the line of clock %0d", label, clock));
        return;
      end
      drive(inputs, samples);
      #1;
      compare(label, clock, expected, expected_res);
      if (res_send === 1'b1) sent++;
      @(posedge clk);
      #1;
    end
    count = $fscanf(fd, "%s", word);
    if (count != 1 || word != "done") fail({label, ": no done line"});
    if (sent != case_results) begin
      fail($sformatf("%s: %0d results sent, %0d expected", label, sent, case_results));
    end
    total_clocks += case_clocks;
    total_results += sent;
    $display("tb_srv: %s case %s, %0d clocks, %0d results, %0d mismatches", BUILD, label,
             case_clocks, sent, case_errors);
  endtask

  initial begin
    string vec;
    string path;
    string word;
    string label;
    int fd;
    int case_clocks;
    int case_results;
    errors = 0;
    cases = 0;
    clocks = 0;
    total_clocks = 0;
    total_results = 0;
    drive(8'h00, '0);
    fmt  = '0;
    step = '0;
    @(posedge clk);
    #1;

    if (!$value$plusargs("vec=%s", vec)) begin
      fail("no +vec=<dir> given");
    end else begin
      path = {vec, "/srv_", BUILD, ".txt"};
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        fail({"cannot open ", path});
      end else begin
        $display("tb_srv: %s build, %0d lanes, reading %s", BUILD, LANES, path);
        while ($fscanf(
            fd, "%s", word
        ) == 1) begin
          if (word != "case" || $fscanf(
                  fd, "%s %d %d", label, case_clocks, case_results
              ) != 3) begin
            fail({"bad case line in ", path});
            break;
          end
          if (case_clocks <= 0 || case_clocks > CASE_CLOCKS_MAX) begin
            fail($sformatf("%s: %0d clocks out of range", label, case_clocks));
            break;
          end
          play_case(fd, label, case_clocks, case_results);
          cases++;
        end
        $fclose(fd);
      end
    end

    $display("tb_srv: %s build, %0d cases, %0d clocks, %0d results", BUILD, cases, total_clocks,
             total_results);
    if (cases == 0) fail("no cases played");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("tb_srv: %0d mismatches", errors);
      $display("TEST FAILED");
      $fatal(1, "tb_srv");
    end
  end

endmodule
