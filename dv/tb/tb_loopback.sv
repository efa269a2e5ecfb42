// Write-then-read loopback testbench

// Counters are updated in place inside the checker processes, which is intended in
// this testbench.
/* verilator lint_off BLKSEQ */

module tb_loopback;
  import dsg_pkg::*;
  import dsg_srv_pkg::*;

  localparam dsg_cfg_t CFG = DSG_BUILD;
  localparam int unsigned LANES = CFG.lanes;
  localparam string TB_NAME = "tb_loopback";
  localparam string BUILD = (LANES == 8) ? "large" : "small";
  localparam int MAX_SECTORS = 2;
  localparam int MAX_BITS = 40000;
  localparam int FIFO_FILL_CLOCKS = 100;
  localparam int WRITE_START_LIMIT = 200;
  localparam int BACK_TO_BACK_CLOCKS = 4;
  localparam int WRITE_LATENCY = 7;
  localparam int STATUS_POLLS = 200;
  localparam longint WATCHDOG = 400000;

  // Register addresses and fields
  localparam logic [APB_ADDR_W-1:0] INT_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] LAST_STATUS = 12'h028;
  localparam logic [APB_ADDR_W-1:0] RECORD_COUNT = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ERROR_COUNT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] WR_STATUS = 12'h038;
  localparam logic [APB_ADDR_W-1:0] WR_COUNT = 12'h03C;
  localparam logic [31:0] WR_DONE = 32'h10;
  localparam logic [31:0] INT_WRITE_END = 32'h08;
  localparam logic [31:0] INT_WRITE_ERROR = 32'h10;
  localparam logic [31:0] INT_SERVO = 32'h180;
  localparam logic [31:0] WR_REFUSED = 32'h01;
  localparam int unsigned RESULT_W = $bits(dsg_srv_result_t);
  localparam int SERVO_WAIT_CLOCKS = 400;

  // Clocks and resets
  logic clk;
  logic rst_n;
  logic host_clk;
  logic host_rst_n;
  int clk_half_ps;
  int host_half_ps;

  // Front end and gates
  logic [PHASE_W-1:0] fe_phase;
  logic [CFG.readers-1:0][GAIN_W-1:0] fe_gain;
  logic read_gate;
  logic write_gate;
  logic servo_gate;
  logic fe_start;
  int phase_offset;

  // Write driver
  logic wd_valid;
  logic [LANES-1:0] wd_nrz;
  logic [LANES-1:0][PRECOMP_W-1:0] wd_precomp;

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
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [AXIS_W-1:0] s_axis_tdata;
  logic s_axis_tlast;

  logic sink_stall;
  int unsigned sink_records;
  int unsigned sink_errors;
  logic sink_all_seen;
  int unsigned edge_errors;

  // Scenario
  string vec;
  int sectors;
  int sector_bits;
  int drain_clocks;
  int wave_words[MAX_SECTORS];
  int wave_offset[MAX_SECTORS];
  int read_clocks[MAX_SECTORS];
  int gate_rise[MAX_SECTORS];
  int gate_fall[MAX_SECTORS];
  logic [31:0] last_status;
  logic [31:0] last_mask;
  int errors;
  longint watchdog;

  // Servo wedge with a write gate inside it
  int wedge_on;
  int wedge_words;
  int wedge_offset;
  int wedge_clocks;
  int wedge_rise;
  int wedge_fall;
  int write_rise;
  int write_fall;
  int refused_gates;
  int refused_bits;
  logic [RESULT_W-1:0] srv_expected;
  int srv_seen;
  logic srv_valid;
  dsg_srv_result_t srv_result;

  // Write port capture and expectations
  logic [AXIS_W-1:0] host_words[MAX_SECTORS*HOST_WORDS];
  logic exp_bits[MAX_BITS];
  logic [PRECOMP_W-1:0] exp_codes[MAX_BITS];
  logic got_bits[$];
  logic [PRECOMP_W-1:0] got_codes[$];
  int valid_bursts;
  logic wd_valid_seen = 1'b0;
  longint clock_count = 0;
  longint gate_clock;
  longint first_valid_clock;
  int source_gap_pct;
  logic [31:0] source_rand = 32'h1234_5678;

  dsg_top_harness #(
      .CFG(CFG),
      .WRITE_SOURCE(1'b0),
      .SINK_SEED   (17)
  ) u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_clk        (host_clk),
      .host_rst_n      (host_rst_n),
      .read_gate       (read_gate),
      .write_gate      (write_gate),
      .servo_gate      (servo_gate),
      .fe_start        (fe_start),
      .phase_offset    (phase_offset),
      .fe_phase        (fe_phase),
      .fe_gain         (fe_gain),
      .fe_pole         (),
      .fe_playing      (),
      .fe_word         (),
      .adc_valid       (),
      .adc_sample      (),
      .wd_valid        (wd_valid),
      .wd_nrz          (wd_nrz),
      .wd_precomp      (wd_precomp),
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
      .m_axis_tvalid   (),
      .m_axis_tready   (),
      .m_axis_tdata    (),
      .m_axis_tlast    (),
      .sink_stall      (sink_stall),
      .sink_records    (sink_records),
      .sink_errors     (sink_errors),
      .sink_all_seen   (sink_all_seen),
      .s_axis_tvalid   (),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (),
      .s_axis_tlast    (),
      .drive_tvalid    (s_axis_tvalid),
      .drive_tdata     (s_axis_tdata),
      .drive_tlast     (s_axis_tlast),
      .source_enable   (1'b0),
      .source_hold     (1'b0),
      .source_rst_n    (host_rst_n),
      .source_sent     (),
      .source_dropped  (),
      .source_in_sector(),
      .source_all_sent (),
      .source_errors   (),
      .irq             (),
      .srv_valid       (srv_valid),
      .srv_result      (srv_result),
      .edge_errors     (edge_errors)
  );

  `include "dsg_tb_host.svh"

  // Stop a hung run
  always @(posedge clk) begin
    watchdog++;
    if (watchdog > WATCHDOG) fail($sformatf("watchdog after %0d clocks", watchdog));
  end

  // Read a register and compare it under a mask
  task automatic expect_register(input string name, input logic [APB_ADDR_W-1:0] addr,
                                 input logic [31:0] value, input logic [31:0] mask);
    logic [31:0] data;
    apb_read(addr, data);
    if (((data ^ value) & mask) != 0) begin
      $display("tb_loopback: %s reads %08h, expected %08h under %08h", name, data, value, mask);
      errors++;
    end else begin
      $display("tb_loopback: %s reads %08h", name, data);
    end
  endtask

  // Read the wedge, when the scenario has one
  task automatic read_wedge();
    int fd;
    wedge_on = 0;
    fd = $fopen({vec, "/wedge_", BUILD, ".txt"}, "r");
    if (fd == 0) return;
    if ($fscanf(
            fd,
            "%d %d %d %d %d %d %d %h",
            wedge_words,
            wedge_offset,
            wedge_clocks,
            wedge_rise,
            wedge_fall,
            write_rise,
            write_fall,
            srv_expected
        ) != 8)
      fail("bad wedge file");
    $fclose(fd);
    wedge_on = 1;
    $display("tb_loopback: servo gate %0d to %0d with a write gate %0d to %0d", wedge_rise,
             wedge_fall, write_rise, write_fall);
  endtask

  // Check the servo result against the model
  always @(posedge host_clk) begin
    if (host_rst_n && srv_valid) begin
      if (wedge_on == 0 || srv_seen > 0) begin
        $display("tb_loopback: servo result %0d not expected", srv_seen);
        errors++;
      end else if (srv_result !== dsg_srv_result_t'(srv_expected)) begin
        $display("tb_loopback: servo result status %0d track %0d wedge %0d amp %0d",
                 srv_result.status, srv_result.track, srv_result.wedge, srv_result.amp);
        $display("tb_loopback:   expected %0h", srv_expected);
        errors++;
      end else begin
        $display("tb_loopback: servo result status %0d track %0d wedge %0d as the model",
                 srv_result.status, srv_result.track, srv_result.wedge);
      end
      srv_seen++;
    end
  end

  // Play the wedge and raise the write gate inside it; the write path must refuse it
  task automatic write_in_wedge();
    int waited;
    logic [31:0] data;
    got_bits.delete();
    got_codes.delete();
    u_harness.g_fe[0].u_fe.load({vec, "/servo_", BUILD, ".hex"}, wedge_words);
    phase_offset = wedge_offset;
    for (int cycle = 0; cycle < wedge_clocks; cycle++) begin
      @(negedge clk);
      fe_start   <= (cycle == 0);
      servo_gate <= (wedge_rise <= cycle) && (cycle < wedge_fall);
      write_gate <= (write_rise <= cycle) && (cycle < write_fall);
    end
    @(negedge clk);
    fe_start   <= 1'b0;
    servo_gate <= 1'b0;
    write_gate <= 1'b0;
    refused_gates++;
    refused_bits = got_bits.size();
    if (refused_bits != 0) begin
      $display("tb_loopback: the write gate inside the wedge wrote %0d bits", refused_bits);
      errors++;
    end

    // Wait for the result and the write status, check both, clear their interrupts
    waited = 0;
    while (srv_seen == 0 && waited < SERVO_WAIT_CLOCKS) begin
      @(posedge clk);
      waited++;
    end
    if (srv_seen == 0) begin
      $display("tb_loopback: no servo result within %0d clocks", SERVO_WAIT_CLOCKS);
      errors++;
    end
    waited = 0;
    do begin
      apb_read(WR_COUNT, data);
      waited++;
      if (waited > STATUS_POLLS) fail($sformatf("WR_COUNT stays at %0d", data));
    end while (data != 32'(1 + refused_gates));
    expect_register("WR_STATUS", WR_STATUS, WR_REFUSED, 32'hFFFF_FFFF);
    expect_register("INT_STATUS", INT_STATUS, INT_WRITE_END | INT_WRITE_ERROR | 32'h80,
                    INT_WRITE_END | INT_WRITE_ERROR | INT_SERVO);
    apb_write(INT_STATUS, INT_WRITE_END | INT_WRITE_ERROR | INT_SERVO);
    expect_register("INT_STATUS", INT_STATUS, 32'h0, INT_WRITE_END | INT_WRITE_ERROR | INT_SERVO);
  endtask

  // Read the scenario
  task automatic read_meta(input string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    if ($fscanf(fd, "%d %d %d", sectors, sector_bits, drain_clocks) != 3) fail("bad meta header");
    if (sectors < 1 || sectors > MAX_SECTORS) fail($sformatf("%0d sectors listed", sectors));
    if (sector_bits > MAX_BITS) fail($sformatf("sector of %0d bits is too long", sector_bits));
    for (int s = 0; s < sectors; s++) begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d",
              wave_words[s],
              wave_offset[s],
              read_clocks[s],
              gate_rise[s],
              gate_fall[s]
          ) != 5)
        fail($sformatf("bad meta line for sector %0d", s));
    end
    $fclose(fd);
    fd = $fopen({vec, "/last_", BUILD, ".txt"}, "r");
    if (fd == 0) fail("cannot open the last-status file");
    if ($fscanf(fd, "%h %h", last_status, last_mask) != 2) fail("bad last-status file");
    $fclose(fd);
    $display("tb_loopback: %s build, %0d sectors of %0d bits", BUILD, sectors, sector_bits);
  endtask

  function automatic logic [31:0] xorshift(input logic [31:0] x);
    logic [31:0] y;
    y = x ^ (x << 13);
    y = y ^ (y >> 17);
    y = y ^ (y << 5);
    return y;
  endfunction

  // Drive the write stream from a request, one word a clock, TLAST on each sector's last word
  int source_requests;
  int source_taken;
  int source_index;
  int source_end;

  always @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      s_axis_tvalid <= 1'b0;
      s_axis_tdata  <= '0;
      s_axis_tlast  <= 1'b0;
      source_index  <= 0;
      source_end    <= 0;
      source_taken  <= 0;
    end else if (source_taken != source_requests) begin
      source_taken <= source_requests;
      source_index <= 0;
      source_end   <= sectors * int'(HOST_WORDS);
    end else if (!s_axis_tvalid || s_axis_tready) begin
      source_rand <= xorshift(source_rand);
      if (source_index < source_end && (source_rand % 100) < 32'(source_gap_pct)) begin
        s_axis_tvalid <= 1'b0;
        s_axis_tlast  <= 1'b0;
      end else if (source_index < source_end) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= host_words[source_index];
        s_axis_tlast  <= (source_index % int'(HOST_WORDS)) == int'(HOST_WORDS) - 1;
        source_index  <= source_index + 1;
      end else begin
        s_axis_tvalid <= 1'b0;
        s_axis_tlast  <= 1'b0;
      end
    end
  end

  // Capture the write port
  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (wd_valid && !wd_valid_seen && valid_bursts == 0) first_valid_clock = clock_count;
    if (wd_valid) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        got_bits.push_back(wd_nrz[lane]);
        got_codes.push_back(wd_precomp[lane]);
      end
    end
    if (wd_valid && !wd_valid_seen) valid_bursts++;
    wd_valid_seen <= wd_valid;
  end

  // Compare the captured sector with the write model, bit for bit
  task automatic check_write(input int s);
    int bit_errors;
    int code_errors;
    $readmemb($sformatf("%s/bits_%0d.bin", vec, s), exp_bits, 0, sector_bits - 1);
    $readmemh($sformatf("%s/codes_%0d.hex", vec, s), exp_codes, 0, sector_bits - 1);
    if (valid_bursts != 1) begin
      $display("tb_loopback: sector %0d written in %0d bursts of wd_valid, expected 1", s,
               valid_bursts);
      errors++;
    end
    if (got_bits.size() != sector_bits) begin
      $display("tb_loopback: sector %0d wrote %0d bits, expected %0d", s, got_bits.size(),
               sector_bits);
      errors++;
    end
    bit_errors  = 0;
    code_errors = 0;
    for (int i = 0; i < sector_bits && i < got_bits.size(); i++) begin
      if (got_bits[i] !== exp_bits[i]) begin
        if (bit_errors < 4)
          $display(
              "tb_loopback: sector %0d bit %0d is %0b, expected %0b", s, i, got_bits[i], exp_bits[i]
          );
        bit_errors++;
      end
      if (got_codes[i] !== exp_codes[i]) begin
        if (code_errors < 4)
          $display(
              "tb_loopback: sector %0d precomp of bit %0d is %0h, expected %0h",
              s,
              i,
              got_codes[i],
              exp_codes[i]
          );
        code_errors++;
      end
    end
    if (bit_errors + code_errors != 0) begin
      $display("tb_loopback: sector %0d has %0d wrong bits and %0d wrong codes", s, bit_errors,
               code_errors);
      errors++;
    end else begin
      $display("tb_loopback: sector %0d written, %0d bits and codes match the model", s,
               got_bits.size());
    end
  endtask

  // Raise the write gate, take one sector off the port, lower the gate
  task automatic write_sector(input int s);
    int waited;
    int latency;
    got_bits.delete();
    got_codes.delete();
    valid_bursts = 0;
    @(posedge clk);
    write_gate <= 1'b1;
    gate_clock = clock_count;
    waited = 0;
    while (!wd_valid) begin
      @(posedge clk);
      waited++;
      if (waited > WRITE_START_LIMIT) begin
        $display("tb_loopback: sector %0d: wd_valid never rose after the write gate", s);
        errors++;
        write_gate <= 1'b0;
        return;
      end
    end
    waited = 0;
    while (wd_valid || waited < 2) begin
      @(posedge clk);
      waited++;
      if (waited > sector_bits / int'(LANES) + WRITE_START_LIMIT)
        fail($sformatf("sector %0d: wd_valid stays high", s));
    end
    write_gate <= 1'b0;

    // The gate is set after clock edge 0, is high behind the synchronizer from edge 2 and in
    // the write path's gate register from edge 3, so the first bits are driven from edge 6
    // and the capture process first takes them at edge 7
    latency = int'(first_valid_clock - gate_clock);
    $display("tb_loopback: sector %0d: first bits taken %0d clocks after the gate, %0d clocks long",
             s, latency, got_bits.size() / int'(LANES));
    if (latency != WRITE_LATENCY) begin
      $display("tb_loopback: sector %0d: first bits %0d clocks after the gate, expected %0d", s,
               latency, WRITE_LATENCY);
      errors++;
    end
    check_write(s);
  endtask

  // Play one sector's waveform through the front end under a read gate
  int start_phase[MAX_SECTORS];

  task automatic read_sector(input int s);
    u_harness.g_fe[0].u_fe.load($sformatf("%s/wave_%s_%0d.hex", vec, BUILD, s), wave_words[s]);
    for (int cycle = 0; cycle < read_clocks[s]; cycle++) begin
      @(negedge clk);
      if (cycle == 0) begin
        // Start every read at the first read's sampling instant, so that each sector
        // sees the same phase however far the timing loop has moved the code
        start_phase[s] = int'(fe_phase);
        phase_offset   = wave_offset[s] + start_phase[0] - start_phase[s];
      end
      fe_start  <= (cycle == 0);
      read_gate <= (gate_rise[s] <= cycle) && (cycle < gate_fall[s]);
      if (cycle % 2000 == 0)
        $display(
            "tb_loopback: read %0d clock %0d, fe_phase %0d fe_gain %0d, %0d records",
            s,
            cycle,
            fe_phase,
            fe_gain[0],
            sink_records
        );
    end
    @(negedge clk);
    fe_start  <= 1'b0;
    read_gate <= 1'b0;
    $display("tb_loopback: read %0d played, phase offset %0d", s, phase_offset);
  endtask

  initial begin
    int waited;
    logic [31:0] data;
    errors = 0;
    watchdog = 0;
    // Enter both resets by a falling edge, so that a random start is cleared before the first
    // clock
    rst_n = 1'b1;
    host_rst_n = 1'b1;
    #1ps;
    rst_n = 1'b0;
    host_rst_n = 1'b0;
    read_gate = 1'b0;
    write_gate = 1'b0;
    servo_gate = 1'b0;
    refused_gates = 0;
    srv_seen = 0;
    fe_start = 1'b0;
    phase_offset = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    sink_stall = 1'b0;
    source_requests = 0;
    valid_bursts = 0;

    if (!$value$plusargs("vec=%s", vec)) fail("no +vec=<dir>");
    if (!$value$plusargs("source_gap_pct=%d", source_gap_pct)) source_gap_pct = 20;
    $display("tb_loopback: clock half periods %0d and %0d ps, write stream idle %0d%% of clocks",
             clk_half_ps, host_half_ps, source_gap_pct);
    read_meta({vec, "/meta_", BUILD, ".txt"});
    read_wedge();
    for (int s = 0; s < sectors; s++) begin
      $readmemh($sformatf("%s/words_%0d.hex", vec, s), host_words, s * int'(HOST_WORDS),
                (s + 1) * int'(HOST_WORDS) - 1);
    end
    u_harness.u_sink.load({vec, "/records_", BUILD, ".txt"});

    // Release the host first, then the channel
    repeat (10) @(posedge host_clk);
    host_rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge host_clk);

    // Program the zone and let the set become active
    clear_reader_words();
    run_apb_script({vec, "/apb_", BUILD, ".txt"});
    repeat (64) @(posedge clk);

    // Queue every sector's words and let the FIFO fill
    @(posedge host_clk);
    source_requests = 1;
    repeat (FIFO_FILL_CLOCKS) @(posedge clk);

    // Write the sectors back to back
    for (int s = 0; s < sectors; s++) begin
      if (wedge_on != 0 && s == 1) write_in_wedge();
      write_sector(s);
      repeat (BACK_TO_BACK_CLOCKS) @(posedge clk);
    end

    // Check the write status once it has crossed
    waited = 0;
    do begin
      apb_read(WR_COUNT, data);
      waited++;
      if (waited > STATUS_POLLS) fail($sformatf("WR_COUNT stays at %0d", data));
    end while (data != 32'(sectors + refused_gates));
    expect_register("WR_COUNT", WR_COUNT, 32'(sectors + refused_gates), 32'hFFFF_FFFF);
    expect_register("WR_STATUS", WR_STATUS, WR_DONE, 32'hFFFF_FFFF);
    expect_register("INT_STATUS", INT_STATUS, INT_WRITE_END, INT_WRITE_END | INT_WRITE_ERROR);

    // Read the sectors back from their waveforms
    for (int s = 0; s < sectors; s++) begin
      read_sector(s);
    end

    // Wait for the records
    waited = 0;
    while (!sink_all_seen && waited < drain_clocks) begin
      @(posedge clk);
      waited++;
      if (waited % 20000 == 0)
        $display("tb_loopback: waiting for records, %0d of %0d seen", sink_records, sectors);
    end
    if (!sink_all_seen) begin
      $display("tb_loopback: %0d records seen after %0d clocks, %0d expected", sink_records,
               waited, sectors);
      errors++;
    end
    errors += sink_errors + edge_errors;
    repeat (20) @(posedge host_clk);
    expect_register("RECORD_COUNT", RECORD_COUNT, 32'(sectors), 32'hFFFF_FFFF);
    expect_register("ERROR_COUNT", ERROR_COUNT, 32'h0, 32'hFFFF_FFFF);
    expect_register("LAST_STATUS", LAST_STATUS, last_status, last_mask);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("tb_loopback failed");
    end
    $finish;
  end

endmodule

/* verilator lint_on BLKSEQ */
