// Throughput testbench

// The checker processes keep their counters in place, which is intended in this
// testbench.
/* verilator lint_off BLKSEQ */

module tb_throughput;
  import dsg_pkg::*;

  localparam dsg_cfg_t CFG = DSG_BUILD;
  localparam int unsigned LANES = CFG.lanes;
  localparam string TB_NAME = "tb_throughput";
  localparam string BUILD = (LANES == 8) ? "large" : "small";
  localparam int POOL = 6;
  localparam int MAX_SECTORS = 64;
  localparam int MAX_RECORDS = 64;
  localparam int MAX_OPTIONS = 16;
  localparam longint WATCHDOG_MARGIN = 100000;

  // Monitor modes of the checks file
  localparam int MODE_EXACT = 0;
  localparam int MODE_RECLAIM = 1;
  localparam int MODE_ANY = 2;
  localparam int MODE_NO_DATA = 3;

  // Clocks and resets
  logic clk;
  logic rst_n;
  logic host_clk;
  logic host_rst_n;
  int clk_half_ps;
  int host_half_ps;

  // Front end and gates
  logic read_gate;
  logic write_gate;
  logic [POOL-1:0] fe_start;
  int phase_offset;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // Streams
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [AXIS_W-1:0] m_axis_tdata;
  logic m_axis_tlast;

  logic sink_stall;
  int unsigned sink_records;
  int unsigned sink_errors;
  logic sink_all_seen;
  logic source_enable;
  logic source_hold;
  int unsigned source_errors;
  int unsigned edge_errors;

  // Scenario
  string vec;
  int pool_count;
  int clocks;
  int sectors;
  int drain_clocks;
  int stall_until;
  int sector_start[MAX_SECTORS];
  int sector_pool[MAX_SECTORS];
  int sector_rise[MAX_SECTORS];
  int sector_fall[MAX_SECTORS];
  int sector_last[MAX_SECTORS];
  int sector_seq[MAX_SECTORS];
  int cycle;
  int errors;
  longint watchdog;
  longint watchdog_limit;
  int chan_clock;

  // Monitor's expectations, one entry per record
  int check_count;
  int check_seq[MAX_RECORDS];
  int check_mode[MAX_RECORDS];
  int check_options[MAX_RECORDS];
  int option_global[MAX_RECORDS][MAX_OPTIONS];
  int option_local[MAX_RECORDS][MAX_OPTIONS];
  int option_converged[MAX_RECORDS][MAX_OPTIONS];
  int option_crc_ok[MAX_RECORDS][MAX_OPTIONS];
  int unsigned option_digest[MAX_RECORDS][MAX_OPTIONS];
  int seq_last[256];

  // Monitor state
  int monitor_records;
  int monitor_errors;
  int unsigned digest;
  int data_words;
  logic monitor_on;

  dsg_top_harness #(
      .CFG           (CFG),
      .FE_MODELS     (POOL),
      .SINK_READY_PCT(100),
      .SINK_SEED     (17),
      .SOURCE_SEED   (13)
  ) u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_clk        (host_clk),
      .host_rst_n      (host_rst_n),
      .read_gate       (read_gate),
      .write_gate      (write_gate),
      .servo_gate      (1'b0),
      .fe_start        (fe_start),
      .phase_offset    (phase_offset),
      .fe_phase        (),
      .fe_gain         (),
      .fe_pole         (),
      .fe_playing      (),
      .fe_word         (),
      .adc_valid       (),
      .adc_sample      (),
      .wd_valid        (),
      .wd_nrz          (),
      .wd_precomp      (),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tlast    (m_axis_tlast),
      .sink_stall      (sink_stall),
      .sink_records    (sink_records),
      .sink_errors     (sink_errors),
      .sink_all_seen   (sink_all_seen),
      .s_axis_tvalid   (),
      .s_axis_tready   (),
      .s_axis_tdata    (),
      .s_axis_tlast    (),
      .drive_tvalid    (1'b0),
      .drive_tdata     ('0),
      .drive_tlast     (1'b0),
      .source_enable   (source_enable),
      .source_hold     (source_hold),
      .source_rst_n    (host_rst_n),
      .source_sent     (),
      .source_dropped  (),
      .source_in_sector(),
      .source_all_sent (),
      .source_errors   (source_errors),
      .irq             (),
      .srv_valid       (),
      .srv_result      (),
      .edge_errors     (edge_errors)
  );

  `include "dsg_tb_host.svh"

  // Read the scenario and load every waveform
  task automatic read_scenario(input string dir);
    int fd;
    int words;
    string name;
    fd = $fopen({dir, "/meta_", BUILD, ".txt"}, "r");
    if (fd == 0) fail({"cannot open ", dir, "/meta_", BUILD, ".txt"});
    if ($fscanf(
            fd,
            "%d %d %d %d %d %d",
            pool_count,
            clocks,
            sectors,
            drain_clocks,
            stall_until,
            phase_offset
        ) != 6)
      fail("bad meta file");
    if (pool_count > POOL) fail($sformatf("%0d waveforms exceed %0d models", pool_count, POOL));
    if (sectors > MAX_SECTORS) fail($sformatf("%0d sectors exceed %0d", sectors, MAX_SECTORS));
    for (int k = 0; k < pool_count; k++) begin
      if ($fscanf(fd, "%s %d", name, words) != 2) fail("bad waveform line in the meta file");
      case (k)
        0: u_harness.g_fe[0].u_fe.load({dir, "/", name}, words);
        1: u_harness.g_fe[1].u_fe.load({dir, "/", name}, words);
        2: u_harness.g_fe[2].u_fe.load({dir, "/", name}, words);
        3: u_harness.g_fe[3].u_fe.load({dir, "/", name}, words);
        4: u_harness.g_fe[4].u_fe.load({dir, "/", name}, words);
        default: u_harness.g_fe[5].u_fe.load({dir, "/", name}, words);
      endcase
    end
    $fclose(fd);

    // Read the gate schedule
    fd = $fopen({dir, "/schedule_", BUILD, ".txt"}, "r");
    if (fd == 0) fail({"cannot open the schedule in ", dir});
    for (int s = 0; s < 256; s++) seq_last[s] = -1;
    for (int i = 0; i < sectors; i++) begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d",
              sector_start[i],
              sector_pool[i],
              sector_rise[i],
              sector_fall[i],
              sector_last[i],
              sector_seq[i]
          ) != 6)
        fail($sformatf("bad schedule line %0d", i));
      if (sector_seq[i] >= 0) seq_last[sector_seq[i]] = sector_last[i];
    end
    $fclose(fd);
    $display("%s: %s build, %0d gates over %0d clocks, %0d waveforms, sink stalled until %0d",
             TB_NAME, BUILD, sectors, clocks, pool_count, stall_until);
  endtask

  // Read the monitor's expectations
  task automatic read_checks(input string dir);
    int fd;
    string tag;
    fd = $fopen({dir, "/checks_", BUILD, ".txt"}, "r");
    if (fd == 0) fail({"cannot open the checks in ", dir});
    check_count = 0;
    forever begin
      if ($fscanf(
              fd,
              "%s %d %d %d",
              tag,
              check_seq[check_count],
              check_mode[check_count],
              check_options[check_count]
          ) != 4)
        break;
      if (tag != "C") fail({"bad check tag ", tag});
      if (check_options[check_count] > MAX_OPTIONS) fail("too many options in the checks");
      for (int o = 0; o < check_options[check_count]; o++) begin
        if ($fscanf(
                fd,
                "%d %d %d %d %h",
                option_global[check_count][o],
                option_local[check_count][o],
                option_converged[check_count][o],
                option_crc_ok[check_count][o],
                option_digest[check_count][o]
            ) != 5)
          fail("bad option line in the checks");
      end
      check_count++;
      if (check_count >= MAX_RECORDS) fail("too many records in the checks");
    end
    $fclose(fd);
  endtask

  // Count channel clocks from the start of play
  always @(posedge clk) begin
    chan_clock++;
    watchdog++;
    if (watchdog > watchdog_limit) fail($sformatf("watchdog after %0d clocks", watchdog));
  end

  // Report a monitor error
  task automatic monitor_error(input string why);
    monitor_errors++;
    if (monitor_errors <= 20) $display("%s: ERROR %s", TB_NAME, why);
  endtask

  // Check one option of a record with data
  task automatic check_option(input int r, input dsg_status_t status, input int unsigned sum);
    int found;
    found = -1;
    for (int o = 0; o < check_options[r]; o++)
      if (option_global[r][o] == int'(status.global_iters)) found = o;
    if (found < 0) begin
      monitor_error(
          $sformatf(
          "record %0d has %0d global iterations, which the model never ran", r, status.global_iters
          ));
      return;
    end
    if (int'(status.local_iters) != option_local[r][found] ||
        int'(status.converged) != option_converged[r][found] ||
        int'(status.crc_ok) != option_crc_ok[r][found] || sum != option_digest[r][found]) begin
      monitor_error($sformatf(
                    "record %0d after %0d global iterations: local %0d converged %0b crc_ok %0b digest %08h, model %0d %0d %0d %08h",
                    r,
                    status.global_iters,
                    status.local_iters,
                    status.converged,
                    status.crc_ok,
                    sum,
                    option_local[r][found],
                    option_converged[r][found],
                    option_crc_ok[r][found],
                    option_digest[r][found]
                    ));
    end
  endtask

  // Check one record against its mode
  task automatic check_record(input int r, input dsg_status_t status, input int unsigned sum,
                              input int words);
    int mode;
    int last;
    if (r >= check_count) begin
      monitor_error($sformatf("record %0d is past the %0d expected", r, check_count));
      return;
    end
    mode = check_mode[r];
    if (int'(status.seq) != check_seq[r])
      monitor_error($sformatf("record %0d has seq %0d, expected %0d", r, status.seq, check_seq[r]));
    if (status.has_data && words != int'(HOST_WORDS))
      monitor_error($sformatf("record %0d has data with %0d words", r, words));
    last = check_options[r] - 1;
    if (mode == MODE_EXACT) begin
      if (status.has_data) check_option(r, status, sum);
    end else if (mode == MODE_NO_DATA) begin
      if (status.has_data) monitor_error($sformatf("record %0d has data, expected none", r));
    end else if (mode == MODE_RECLAIM || mode == MODE_ANY) begin
      if (status.has_data && status.partial) begin
        if (status.reason != END_OK || status.global_iters == 0)
          monitor_error($sformatf(
                        "partial record %0d has reason %0d and %0d global iterations",
                        r,
                        status.reason,
                        status.global_iters
                        ));
        check_option(r, status, sum);
      end else if (status.has_data) begin
        if (status.reason != END_OK || int'(status.global_iters) != option_global[r][last])
          monitor_error($sformatf(
                        "record %0d ended with reason %0d after %0d global iterations",
                        r,
                        status.reason,
                        status.global_iters
                        ));
        check_option(r, status, sum);
      end else begin
        if (status.global_iters != 0 || status.local_iters != 0 || status.partial ||
            status.converged || !(status.reason == END_RECLAIMED ||
            (mode == MODE_ANY && status.reason == END_NO_SLOT)))
          monitor_error($sformatf("record %0d without data has status %08h", r, status));
      end
    end
  endtask

  // Watch the read stream, measure each record and check its iterations
  always @(posedge host_clk) begin
    dsg_status_t status;
    int latency;
    if (monitor_on && m_axis_tvalid && m_axis_tready) begin
      if (!m_axis_tlast) begin
        digest = digest * 31 + m_axis_tdata;
        data_words++;
      end else begin
        status  = dsg_status_t'(m_axis_tdata);
        latency = (seq_last[status.seq] >= 0) ? chan_clock - seq_last[status.seq] : -1;
        $display(
            "%s: record %0d seq %0d status %08h data %0d tlast %0d latency %0d global %0d local %0d reason %0d partial %0b",
            TB_NAME, monitor_records, status.seq, m_axis_tdata, status.has_data, chan_clock,
            latency, status.global_iters, status.local_iters, status.reason, status.partial);
        check_record(monitor_records, status, digest, data_words);
        monitor_records++;
        digest = 0;
        data_words = 0;
      end
    end
  end

  // Print the buffer's grants and allocations, for comparison with the schedule model
  always @(posedge clk) begin
    if (monitor_on) begin
      if (u_harness.u_dut.cap_rsp.alloc_ok || u_harness.u_dut.cap_rsp.alloc_fail)
        $display(
            "%s: alloc %s clock %0d",
            TB_NAME,
            u_harness.u_dut.cap_rsp.alloc_ok ? "ok" : "fail",
            chan_clock
        );
      if (u_harness.u_dut.det_req.start)
        $display(
            "%s: det start seq %0d iter %0d clock %0d",
            TB_NAME,
            u_harness.u_dut.det_req.desc.seq,
            u_harness.u_dut.det_req.desc.global_iter,
            chan_clock
        );
      if (u_harness.u_dut.det_req.cancel) $display("%s: det cancel clock %0d", TB_NAME, chan_clock);
      if (u_harness.u_dut.det_rsp.done) $display("%s: det done clock %0d", TB_NAME, chan_clock);
      if (u_harness.u_dut.dec_req.start)
        $display(
            "%s: dec start seq %0d iter %0d clock %0d",
            TB_NAME,
            u_harness.u_dut.dec_req.desc.seq,
            u_harness.u_dut.dec_req.desc.global_iter,
            chan_clock
        );
      if (u_harness.u_dut.dec_req.cancel) $display("%s: dec cancel clock %0d", TB_NAME, chan_clock);
      if (u_harness.u_dut.dec_rsp.done)
        $display(
            "%s: dec done local %0d converged %0b clock %0d",
            TB_NAME,
            u_harness.u_dut.dec_rsp.local_iters,
            u_harness.u_dut.dec_rsp.converged,
            chan_clock
        );
    end
  end

  // Run one scenario from reset
  task automatic run_scenario(input string dir, input int index);
    int waited;

    // Reset both domains and the models
    rst_n <= 1'b0;
    host_rst_n <= 1'b0;
    read_gate <= 1'b0;
    fe_start <= '0;
    monitor_on <= 1'b0;
    repeat (10) @(posedge host_clk);
    repeat (4) @(posedge clk);

    read_scenario(dir);
    read_checks(dir);
    u_harness.u_sink.load({dir, "/records_", BUILD, ".txt"});
    watchdog = 0;
    watchdog_limit = longint'(clocks) + longint'(drain_clocks) + WATCHDOG_MARGIN;
    monitor_records = 0;
    monitor_errors = 0;
    digest = 0;
    data_words = 0;
    sink_stall = (stall_until >= 0);

    // Release the host first, then the channel
    host_rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge host_clk);

    // Program the zone and let the set become active
    run_apb_script({dir, "/apb_", BUILD, ".txt"});
    repeat (64) @(posedge clk);

    // Start each waveform and drive the gates clock by clock
    monitor_on <= 1'b1;
    for (cycle = 0; cycle < clocks; cycle++) begin
      logic gate;
      @(negedge clk);
      if (cycle == 0) chan_clock = 0;
      gate = 1'b0;
      fe_start <= '0;
      for (int i = 0; i < sectors; i++) begin
        if (sector_start[i] == cycle) fe_start[sector_pool[i]] <= 1'b1;
        if (sector_rise[i] <= cycle && cycle < sector_fall[i]) gate = 1'b1;
      end
      read_gate <= gate;
      if (stall_until >= 0 && cycle == stall_until) begin
        $display("%s: clock %0d, releasing the read stream after %0d records", TB_NAME, cycle,
                 monitor_records);
        sink_stall <= 1'b0;
      end
      if (cycle % 20000 == 0) begin
        $display("%s: clock %0d, %0d records seen, %0d monitor errors", TB_NAME, cycle,
                 monitor_records, monitor_errors);
      end
    end
    @(negedge clk);
    fe_start   <= '0;
    read_gate  <= 1'b0;
    sink_stall <= 1'b0;
    $display("%s: scenario %0d (%s): gates done at clock %0d, %0d records seen", TB_NAME, index,
             dir, chan_clock, monitor_records);

    // Wait for the records, then check the counters
    waited = 0;
    while (!sink_all_seen && waited < drain_clocks) begin
      @(posedge clk);
      waited++;
      if (waited % 50000 == 0)
        $display("%s: drain clock %0d, %0d records seen", TB_NAME, waited, monitor_records);
    end
    if (!sink_all_seen) begin
      $display("%s: %0d records seen after %0d clocks of drain, more expected", TB_NAME,
               sink_records, waited);
      errors++;
    end
    repeat (200) @(posedge clk);
    if (monitor_records != check_count) begin
      $display("%s: %0d records seen, %0d expected", TB_NAME, monitor_records, check_count);
      errors++;
    end
    run_apb_script({dir, "/end_", BUILD, ".txt"});
    $display(
        "%s: scenario %0d (%s): %0d records, last at clock %0d, %0d sink errors, %0d monitor errors",
        TB_NAME, index, dir, monitor_records, chan_clock, sink_errors, monitor_errors);
    errors += sink_errors + monitor_errors;
  endtask

  initial begin
    int fd;
    int count;
    int index;
    string dir;
    string list;
    errors = 0;
    cycle = 0;
    watchdog = 0;
    watchdog_limit = 64'd1000000;
    chan_clock = 0;
    monitor_on = 1'b0;
    rst_n = 1'b0;
    host_rst_n = 1'b0;
    read_gate = 1'b0;
    write_gate = 1'b0;
    fe_start = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    sink_stall = 1'b0;
    source_enable = 1'b0;
    source_hold = 1'b1;

    // Run every scenario of the list
    if (!$value$plusargs("vec=%s", vec)) fail("no +vec=<dir>");
    if (!$value$plusargs("scenarios=%s", list)) list = {"scenarios_", BUILD, ".txt"};
    fd = $fopen({vec, "/", list}, "r");
    if (fd == 0) fail({"cannot open ", vec, "/", list});
    index = 0;
    forever begin
      count = $fscanf(fd, "%s", dir);
      if (count != 1) break;
      run_scenario({vec, "/", dir}, index);
      index++;
    end
    $fclose(fd);
    if (index == 0) fail("no scenario listed");

    errors += source_errors + edge_errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors over %0d scenarios", errors, index);
      $error("tb_throughput failed");
    end
    $finish;
  end

endmodule

/* verilator lint_on BLKSEQ */
