// Top-level corner-case testbench

// Counters are updated in place inside the checker processes, which is intended in
// this testbench.
/* verilator lint_off BLKSEQ */

module tb_corner;
  import dsg_pkg::*;

  localparam dsg_cfg_t CFG = DSG_BUILD;
  localparam int unsigned LANES = CFG.lanes;
  localparam string TB_NAME = "tb_corner";
  localparam string BUILD = (LANES == 8) ? "large" : "small";
  localparam int MAX_SECTORS = 40;
  localparam int MAX_WAVES = 8;
  localparam int MAX_BITS = 40000;
  localparam int WRITE_START_LIMIT = 200;
  localparam int WRITE_LATENCY = 7;
  localparam int GATE_CLOCKS = 8;
  localparam int SECOND_GATE_CLOCK = 16;
  localparam int SWAP_DELAY_CLOCKS = 200;
  localparam int BEAT_LIMIT = 400000;
  localparam int DRAIN_LIMIT = 400000;
  localparam int FILL_CLOCKS = 100;
  localparam int FIRST_WORDS = 24;
  localparam int PULSE_PS = 300;
  localparam int GATE_MARGIN = 16;
  localparam longint WATCHDOG = 4000000;

  // Register addresses
  localparam logic [APB_ADDR_W-1:0] ZONE_SEL = 12'h00C;

  // Clocks and resets
  logic clk;
  logic rst_n;
  logic host_clk;
  logic host_rst_n;
  int clk_half_ps;
  int host_half_ps;

  // Front end and gates
  logic [PHASE_W-1:0] fe_phase;
  logic read_gate;
  logic write_gate;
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
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [AXIS_W-1:0] m_axis_tdata;
  logic m_axis_tlast;
  logic s_axis_tvalid;
  logic s_axis_tready;

  // Stream models
  logic sink_stall;
  int unsigned sink_records;
  int unsigned sink_errors;
  logic sink_all_seen;
  logic source_enable;
  logic source_hold;
  logic source_rst_n;
  logic source_keep;
  int unsigned source_sent;
  int unsigned source_dropped;
  int unsigned source_errors;
  int unsigned edge_errors;

  // Scenario
  string vec;
  int sector_count;
  int sector_bits[MAX_SECTORS];
  int wave_count;
  int wave_words[MAX_WAVES];
  int wave_offset[MAX_WAVES];
  int read_clocks[MAX_WAVES];
  int gate_rise[MAX_WAVES];
  int gate_fall[MAX_WAVES];
  int start_phase;
  logic start_phase_known;
  int errors;
  longint watchdog;

  // Write port capture
  logic exp_bits[MAX_BITS];
  logic [PRECOMP_W-1:0] exp_codes[MAX_BITS];
  logic got_bits[$];
  logic [PRECOMP_W-1:0] got_codes[$];
  int valid_bursts;
  logic dry_start;
  logic wd_valid_seen = 1'b0;
  longint clock_count = 0;
  longint first_valid_clock;

  // Reset monitors
  int apb_waits;
  logic host_rst_n_before;
  longint gate_clocks = 0;

  // Read stream monitor
  int packet_beats;
  logic [AXIS_W-1:0] packet_words[$];
  logic filler_armed;
  int filler_cut;
  logic [AXIS_W-1:0] filler_words[HOST_WORDS];

  dsg_top_harness #(
      .CFG(CFG),
      .SINK_SEED(23),
      .SOURCE_SEED(29)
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
      .fe_phase        (fe_phase),
      .fe_gain         (),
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
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tlast    (m_axis_tlast),
      .sink_stall      (sink_stall),
      .sink_records    (sink_records),
      .sink_errors     (sink_errors),
      .sink_all_seen   (sink_all_seen),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (),
      .s_axis_tlast    (),
      .drive_tvalid    (1'b0),
      .drive_tdata     ('0),
      .drive_tlast     (1'b0),
      .source_enable   (source_enable),
      .source_hold     (source_hold),
      .source_rst_n    (source_rst_n),
      .source_sent     (source_sent),
      .source_dropped  (source_dropped),
      .source_in_sector(),
      .source_all_sent (),
      .source_errors   (source_errors),
      .irq             (),
      .srv_valid       (),
      .srv_result      (),
      .edge_errors     (edge_errors)
  );

  `include "dsg_tb_host.svh"

  // Reset the write-stream source with the host side, unless a step keeps it out
  assign source_rst_n = host_rst_n || source_keep;

  // Stop a hung run
  always @(posedge clk) begin
    watchdog++;
    if (watchdog > WATCHDOG) fail($sformatf("watchdog after %0d clocks", watchdog));
  end

  // Report an error
  task automatic flag(input string why);
    $display("tb_corner: ERROR %s", why);
    errors++;
  endtask

  // Count the host clock edges after a channel reset alone falls, 1 at the first (E1), or -1
  // after a host reset. An edge in the time step of the fall is not counted, and such a fall is
  // noted, because either edge may then act as E1.
  int  fall_edges = -1;
  time fall_time = 0;
  time host_edge_time = 0;
  bit  fall_on_edge = 1'b0;
  always @(negedge rst_n) begin
    fall_time    = $time;
    fall_on_edge = host_edge_time == $time;
    fall_edges   = host_rst_n ? 0 : -1;
  end
  always @(negedge host_rst_n) fall_edges = -1;

  // Check the ports closed while the logic behind them is in reset, skipping the host clock in
  // which the testbench drives the host reset low. Skip the first host clock of the run for
  // s_axis_tready, whose flag behind a crossing reset that starts low from a random start clears
  // only at that clock. After a channel reset alone the stream still takes beats at E1 and E2,
  // so s_axis_tready is checked from E3 on.
  bit host_clocked = 1'b0;
  always @(posedge host_clk) begin
    host_edge_time = $time;
    if ($time == fall_time) fall_on_edge = 1'b1;
    else if (fall_edges >= 0 && fall_edges < 1000) fall_edges++;
    if (!rst_n && host_clocked && s_axis_tready && (fall_edges < 0 || fall_edges >= 3))
      flag("s_axis_tready high while rst_n is low");
    if (!host_rst_n && !host_rst_n_before && pready) flag("pready high while host_rst_n is low");
    host_rst_n_before = host_rst_n;
    host_clocked = 1'b1;
  end

  // Keep the words of a cut packet that reached the read stream's output register by E2, one
  // time unit after that edge. The delay is given in units, because a literal in ps rounds to
  // no delay in a simulator whose default unit is longer.
  int filler_kept = -1;
  always @(negedge rst_n) filler_kept = -1;
  always begin
    @(posedge host_clk);
    #1;
    if (fall_edges == 2 && !fall_on_edge && filler_armed && filler_kept < 0)
      filler_kept = packet_beats + int'(m_axis_tvalid);
  end

  // The testbench moves rst_n only between a falling edge and the next rising edge. Skip the
  // first clock of the run, because a reset net that starts low from a random start has no
  // falling edge and clears its flops only at that clock.
  bit chan_clocked = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && chan_clocked && wd_valid) flag("wd_valid high while rst_n is low");
    chan_clocked = 1'b1;
  end

  // Check the host reset from the first host clock after it falls
  always @(negedge clk) begin
    if (!host_rst_n && !host_rst_n_before && wd_valid)
      flag("wd_valid high while host_rst_n is low");
  end

  // Count the channel clocks since either gate last was low
  always @(posedge clk) begin
    gate_clocks <= (read_gate || write_gate) ? gate_clocks + 1 : 0;
  end

  // Count the APB wait states
  always @(posedge host_clk) begin
    if (psel && penable && !pready) apb_waits++;
  end

  // Count the beats of the packet on the read stream and check a filled packet
  always @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      packet_beats = 0;
      packet_words.delete();
    end else if (m_axis_tvalid && m_axis_tready) begin
      packet_beats++;
      packet_words.push_back(m_axis_tdata);
      if (m_axis_tlast) begin
        if (filler_armed) check_filler();
        packet_beats = 0;
        packet_words.delete();
      end
    end
  end

  // Check that a packet cut by a channel reset holds its data, then zeros
  task automatic check_filler();
    int real_words;
    int nonzero;
    filler_armed = 1'b0;
    if (packet_words.size() != int'(HOST_WORDS) + 1) begin
      flag($sformatf("filled packet has %0d words", packet_words.size()));
      return;
    end
    real_words = 0;
    while (real_words < int'(HOST_WORDS) && packet_words[real_words] == filler_words[real_words])
      real_words++;
    nonzero = 0;
    for (int i = real_words; i < int'(HOST_WORDS); i++) if (packet_words[i] != '0) nonzero++;
    if (nonzero != 0)
      flag($sformatf("filled packet has %0d words that are neither data nor 0", nonzero));
    if (real_words < filler_cut)
      flag($sformatf(
           "filled packet keeps %0d data words, %0d were sent before the reset",
           real_words,
           filler_cut
           ));
    if (filler_kept >= 0 && real_words != filler_kept)
      flag($sformatf(
           "filled packet keeps %0d data words, %0d reached the output register by E2",
           real_words,
           filler_kept
           ));
    $display("tb_corner: filled packet keeps %0d data words, cut after %0d, %0d by E2, status %08h",
             real_words, filler_cut, filler_kept, packet_words[HOST_WORDS]);
  endtask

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

  // Read the tables of write sectors and waveforms
  task automatic read_tables();
    int fd;
    fd = $fopen({vec, "/sectors_", BUILD, ".txt"}, "r");
    if (fd == 0) fail("cannot open the sector table");
    sector_count = 0;
    while (sector_count < MAX_SECTORS && $fscanf(
        fd, "%d", sector_bits[sector_count]
    ) == 1) begin
      if (sector_bits[sector_count] > MAX_BITS) fail("write sector too long");
      sector_count++;
    end
    $fclose(fd);
    fd = $fopen({vec, "/waves_", BUILD, ".txt"}, "r");
    if (fd == 0) fail("cannot open the waveform table");
    wave_count = 0;
    while (wave_count < MAX_WAVES && $fscanf(
        fd,
        "%d %d %d %d %d",
        wave_words[wave_count],
        wave_offset[wave_count],
        read_clocks[wave_count],
        gate_rise[wave_count],
        gate_fall[wave_count]
    ) == 5) begin
      wave_count++;
    end
    $fclose(fd);
    $display("tb_corner: %s build, %0d write sectors, %0d waveforms", BUILD, sector_count,
             wave_count);
  endtask

  // Compare the captured bits of a sector with the write model, all of them or a prefix
  task automatic check_write(input int s, input bit prefix);
    int bit_errors;
    int code_errors;
    int count;
    $readmemb($sformatf("%s/bits_%s_%0d.bin", vec, BUILD, s), exp_bits, 0, sector_bits[s] - 1);
    $readmemh($sformatf("%s/codes_%s_%0d.hex", vec, BUILD, s), exp_codes, 0, sector_bits[s] - 1);
    if (valid_bursts != 1) flag($sformatf("sector %0d in %0d bursts of wd_valid", s, valid_bursts));
    if (!prefix && got_bits.size() != sector_bits[s])
      flag($sformatf("sector %0d wrote %0d bits, expected %0d", s, got_bits.size(), sector_bits[s]
           ));
    if (prefix && got_bits.size() >= sector_bits[s])
      flag($sformatf("cut sector %0d wrote all %0d bits", s, got_bits.size()));
    count = (got_bits.size() < sector_bits[s]) ? got_bits.size() : sector_bits[s];
    bit_errors = 0;
    code_errors = 0;
    for (int i = 0; i < count; i++) begin
      if (got_bits[i] !== exp_bits[i]) begin
        if (bit_errors < 4)
          $display(
              "tb_corner: sector %0d bit %0d is %0b, expected %0b", s, i, got_bits[i], exp_bits[i]
          );
        bit_errors++;
      end
      if (got_codes[i] !== exp_codes[i]) begin
        if (code_errors < 4)
          $display(
              "tb_corner: sector %0d precomp of bit %0d is %0h, expected %0h",
              s,
              i,
              got_codes[i],
              exp_codes[i]
          );
        code_errors++;
      end
    end
    if (bit_errors + code_errors != 0) begin
      flag($sformatf(
           "sector %0d has %0d wrong bits and %0d wrong codes of %0d",
           s,
           bit_errors,
           code_errors,
           count
           ));
    end else begin
      $display("tb_corner: sector %0d, %0d bits and codes match the model", s, count);
    end
  endtask

  // Raise the write gate and wait for the first bits
  task automatic start_write(input int s, output bit started);
    int waited;
    longint gate_clock;

    // Have the sector's first words in the FIFO before the gate, unless the test runs it dry
    waited = 0;
    while (!dry_start && (u_harness.g_source.u_source.sector_index < s ||
                          (u_harness.g_source.u_source.sector_index == s &&
                           u_harness.g_source.u_source.word_index < FIRST_WORDS))) begin
      @(posedge host_clk);
      waited++;
      if (waited > BEAT_LIMIT) fail($sformatf("sector %0d never reached the write stream", s));
    end
    got_bits.delete();
    got_codes.delete();
    valid_bursts = 0;
    started = 1'b0;
    @(posedge clk);
    write_gate <= 1'b1;
    gate_clock = clock_count;
    waited = 0;
    while (!wd_valid) begin
      @(posedge clk);
      waited++;
      if (waited > WRITE_START_LIMIT) begin
        flag($sformatf("sector %0d: wd_valid never rose after the write gate", s));
        write_gate <= 1'b0;
        return;
      end
    end
    @(posedge clk);

    // The gate is high behind the synchronizer from edge 2 and in the write path's gate
    // register from edge 3, the first bits are driven from edge 6 and the capture process
    // first takes them at edge 7
    if (int'(first_valid_clock - gate_clock) != WRITE_LATENCY)
      flag($sformatf(
           "sector %0d: first bits %0d clocks after the gate, expected %0d",
           s,
           first_valid_clock - gate_clock,
           WRITE_LATENCY
           ));
    started = 1'b1;
  endtask

  // Wait for the end of a sector on the write port and lower the gate
  task automatic finish_write(input int s);
    int waited;
    waited = 0;
    while (wd_valid) begin
      @(posedge clk);
      waited++;
      if (waited > sector_bits[s] / int'(LANES) + WRITE_START_LIMIT)
        fail($sformatf("sector %0d: wd_valid stays high", s));
    end
    @(posedge clk);
    write_gate <= 1'b0;
    check_write(s, 1'b0);
  endtask

  // Write one sector, waiting for its words on the stream or not
  task automatic write_sector(input int s, input bit dry);
    bit started;
    $display("tb_corner: writing sector %0d%s", s, dry ? " with no wait for its words" : "");
    dry_start = dry;
    start_write(s, started);
    dry_start = 1'b0;
    if (started) finish_write(s);
  endtask

  // Write one sector and run a register script while it is on the port
  task automatic write_swap(input int s, input string script);
    bit started;
    $display("tb_corner: writing sector %0d, then %s in mid-sector", s, script);
    start_write(s, started);
    if (!started) return;
    repeat (SWAP_DELAY_CLOCKS) @(posedge clk);
    if (!wd_valid) flag($sformatf("sector %0d ended before the commit", s));
    fork
      run_apb_script({vec, "/apb_", BUILD, "_", script, ".txt"});
      finish_write(s);
    join
  endtask

  // Play one waveform through the front end under a read gate, with a channel reset pulse in
  // one clock if pulse_cycle is not negative
  task automatic read_sector(input int r, input int pulse_cycle);
    $display("tb_corner: reading waveform %0d, %0d records so far", r, sink_records);
    u_harness.g_fe[0].u_fe.load($sformatf("%s/wave_%s_%0d.hex", vec, BUILD, r), wave_words[r]);
    for (int cycle = 0; cycle < read_clocks[r]; cycle++) begin
      @(negedge clk);
      if (cycle == 0) begin
        // Start every read at the first read's sampling instant, so that each sector
        // sees the same phase however far the timing loop has moved the code
        if (!start_phase_known) start_phase = int'(fe_phase);
        start_phase_known = 1'b1;
        phase_offset = wave_offset[r] + start_phase - int'(fe_phase);
      end
      fe_start  <= (cycle == 0);
      read_gate <= (gate_rise[r] <= cycle) && (cycle < gate_fall[r]);
      if (cycle == pulse_cycle) begin
        $display("tb_corner: channel reset pulse of %0d ps in read clock %0d, gate %0b", PULSE_PS,
                 cycle, read_gate);
        #(clk_half_ps / 2);
        rst_n = 1'b0;
        #(PULSE_PS);
        rst_n = 1'b1;
      end
    end
    @(negedge clk);
    fe_start  <= 1'b0;
    read_gate <= 1'b0;
  endtask

  // Raise the gates of the first channel clocks after a reset
  task automatic first_gates(input string gates);
    if (gates == "read" || gates == "read_write") begin
      read_gate <= 1'b1;
      repeat (GATE_CLOCKS) @(negedge clk);
      read_gate <= 1'b0;
    end
    if (gates == "read_write") repeat (SECOND_GATE_CLOCK - GATE_CLOCKS) @(negedge clk);
    if (gates == "write" || gates == "read_write") begin
      write_gate <= 1'b1;
      repeat (GATE_CLOCKS) @(negedge clk);
      write_gate <= 1'b0;
    end
  endtask

  // APB read in the first host clock after a reset. After a channel reset the host side is
  // live, so the setup phase is driven at the release and meets the first host clock edge.
  task automatic first_read(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] value,
                            input logic [31:0] mask, input bit no_wait);
    logic [31:0] data;
    apb_waits = 0;
    apb_read(addr, data, no_wait);
    if (((data ^ value) & mask) != 0)
      flag($sformatf(
           "first access after the reset reads %03h as %08h, expected %08h under %08h",
           addr,
           data,
           value,
           mask
           ));
    else
      $display(
          "tb_corner: first access after the reset reads %03h as %08h, %0d wait states",
          addr,
          data,
          apb_waits
      );
    if (no_wait && apb_waits != 0)
      flag($sformatf("first access after the channel reset took %0d wait states", apb_waits));
  endtask

  // Check the stream handshakes of the first host clock after a reset. A channel reset alone
  // that ends before E2 leaves the stream taking beats up to that edge, so its first host clock
  // may still take one.
  task automatic first_beats(input bit packet_open);
    int first_edge;
    first_edge = (fall_edges >= 0) ? fall_edges + 1 : 0;
    @(posedge host_clk);
    if (s_axis_tready && first_edge != 0 && first_edge <= 2)
      $display(
          "tb_corner: write-stream beat %0s in the first host clock, which ends at E%0d",
          s_axis_tvalid ? "taken and lost" : "not offered",
          first_edge
      );
    else if (s_axis_tready)
      flag($sformatf(
           "write stream ready in the first host clock after the reset (TVALID %0b)", s_axis_tvalid
           ));
    else if (s_axis_tvalid)
      $display("tb_corner: write-stream beat offered in the first host clock, not accepted yet");
    if (!packet_open && m_axis_tvalid)
      flag("read stream valid in the first host clock after the reset");
  endtask

  // Channel reset alone, then the first-clock accesses
  task automatic chan_reset(input int hold, input string gates, input logic [31:0] addr,
                            input logic [31:0] value, input logic [31:0] mask);
    bit packet_open;
    @(negedge clk);
    $display(
        "tb_corner: channel reset for %0d clocks (0 for a pulse of %0d ps), %0d beats into the packet",
        hold, PULSE_PS, packet_beats);
    if (filler_armed) filler_cut = packet_beats;
    rst_n = 1'b0;
    read_gate  <= 1'b0;
    write_gate <= 1'b0;
    if (hold == 0) #(PULSE_PS);
    repeat (hold) @(negedge clk);
    packet_open = packet_beats != 0;
    if (packet_open) $display("tb_corner: the filled packet is still open at the release");
    rst_n = 1'b1;
    fork
      first_gates(gates);
      first_read(addr[APB_ADDR_W-1:0], value, mask, 1'b1);
      first_beats(packet_open);
    join
  endtask

  // Channel reset with a register script run while it is held
  task automatic chan_reset_apb(input int hold, input string script, input int limit);
    longint start;
    longint took;
    @(negedge clk);
    $display("tb_corner: channel reset for %0d clocks, register script %s inside it", hold, script);
    rst_n = 1'b0;
    start = clock_count;
    repeat (2) @(posedge host_clk);
    run_apb_script({vec, "/apb_", BUILD, "_", script, ".txt"});
    took = clock_count - start;
    if (took > limit)
      flag($sformatf("register script in the channel reset took %0d clocks, limit %0d", took, limit
           ));
    while (clock_count - start < hold) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Host reset alone, then the first-clock accesses
  task automatic host_reset(input int hold, input string gates, input logic [31:0] addr,
                            input logic [31:0] value, input logic [31:0] mask);
    @(negedge host_clk);
    $display(
        "tb_corner: host reset for %0d host clocks (0 for a pulse of %0d ps), %0d beats into the packet",
        hold, PULSE_PS, packet_beats);
    host_rst_n = 1'b0;
    if (hold == 0) #(PULSE_PS);
    repeat (hold) @(negedge host_clk);
    host_rst_n = 1'b1;
    fork
      first_gates(gates);
      first_read(addr[APB_ADDR_W-1:0], value, mask, 1'b0);
      first_beats(1'b0);
    join
  endtask

  // Host reset alone under a gate that must be high for GATE_MARGIN channel clocks before the
  // reset falls, through the reset and for GATE_MARGIN channel clocks after its release, so
  // that the channel sees the reset with the gate high at any clock phase
  task automatic host_reset_held(input int hold, input logic [31:0] addr, input logic [31:0] value,
                                 input logic [31:0] mask);
    longint start;
    longint high_before;
    @(negedge clk);
    start = clock_count;
    high_before = gate_clocks;
    if (high_before < GATE_MARGIN)
      flag($sformatf(
           "gate high for %0d clocks before the host reset, expected %0d", high_before, GATE_MARGIN
           ));
    @(negedge host_clk);
    $display("tb_corner: host reset for %0d host clocks under a gate high for %0d clocks", hold,
             high_before);
    host_rst_n = 1'b0;
    repeat (hold) @(negedge host_clk);
    host_rst_n = 1'b1;
    fork
      first_read(addr[APB_ADDR_W-1:0], value, mask, 1'b0);
      first_beats(1'b0);
      begin
        repeat (GATE_MARGIN) @(posedge clk);
        @(negedge clk);
        if (gate_clocks - high_before != clock_count - start)
          flag("gate fell during the host reset or just after it");
        else
          $display("tb_corner: gate high for %0d clocks from before the host reset", gate_clocks);
      end
    join
  endtask

  // Play one waveform under the read gate with the host reset held from read clock
  // reset_cycle
  task automatic read_host_reset(input int r, input int reset_cycle, input int hold,
                                 input logic [31:0] addr, input logic [31:0] value,
                                 input logic [31:0] mask);
    if (reset_cycle - gate_rise[r] < GATE_MARGIN || gate_fall[r] <= reset_cycle)
      fail($sformatf(
           "host reset in read clock %0d lies outside the gate of waveform %0d", reset_cycle, r));
    fork
      read_sector(r, -1);
      begin
        while (!read_gate) @(negedge clk);
        repeat (reset_cycle - gate_rise[r]) @(negedge clk);
        host_reset_held(hold, addr, value, mask);
      end
    join
  endtask

  // Write one sector and hold the host reset after clocks clocks, with the write gate kept
  // high through it and for held clocks after it
  task automatic write_host_reset(input int s, input int clocks, input int hold, input int held,
                                  input logic [31:0] addr, input logic [31:0] value,
                                  input logic [31:0] mask);
    bit started;
    $display("tb_corner: writing sector %0d, host reset under the gate after %0d clocks", s,
             clocks);
    start_write(s, started);
    if (!started) return;
    repeat (clocks) @(posedge clk);
    if (!wd_valid) flag($sformatf("sector %0d ended before the reset", s));
    host_reset_held(hold, addr, value, mask);
    repeat (held) @(posedge clk);
    write_gate <= 1'b0;
    @(posedge clk);
    check_write(s, 1'b1);
  endtask

  // Host reset with the source kept out of it, offering the next sector's first word
  // through the reset and in the first host clock after it
  task automatic host_reset_offer(input int hold);
    if (u_harness.g_source.u_source.word_index != 0 || source_enable)
      fail("host_reset_offer needs the source stopped between sectors");
    @(negedge host_clk);
    $display("tb_corner: host reset for %0d host clocks, a write-stream word offered through it",
             hold);
    source_keep   = 1'b1;
    host_rst_n    = 1'b0;
    source_enable = 1'b1;
    repeat (hold) @(negedge host_clk);
    if (!s_axis_tvalid) flag("no write-stream word offered before the host reset ends");
    host_rst_n = 1'b1;
    first_beats(1'b0);
    source_keep = 1'b0;
  endtask

  // Host reset while a ZONE_SEL write waits for the channel
  task automatic host_commit(input int zone, input int access_clocks, input int hold,
                             input string gates);
    bit done;
    done = 1'b0;
    $display("tb_corner: ZONE_SEL write of zone %0d, host reset in its access phase", zone);
    fork
      begin
        apb_write(ZONE_SEL, 32'(zone));
        done = 1'b1;
      end
      begin
        while (!(psel && penable)) @(posedge host_clk);
        repeat (access_clocks) @(posedge host_clk);
        if (done || pready) flag("the ZONE_SEL write completed before the host reset");
        @(negedge host_clk);
        host_rst_n = 1'b0;
        repeat (hold) @(negedge host_clk);
        host_rst_n = 1'b1;
        fork
          begin
            @(negedge clk);
            first_gates(gates);
          end
          first_beats(1'b0);
        join
      end
    join
    $display("tb_corner: the ZONE_SEL write completed after the host reset");
  endtask

  // Length of a reset given in ps, host clocks (h) or channel clocks (c)
  task automatic reset_length(input string text, output longint length);
    int count;
    string unit;
    if ($sscanf(text, "%d%s", count, unit) != 2 || count <= 0) fail({"bad reset length ", text});
    if (unit == "ps") length = count;
    else if (unit == "h") length = longint'(count) * 2 * host_half_ps;
    else if (unit == "c") length = longint'(count) * 2 * clk_half_ps;
    else fail({"bad reset length ", text});
  endtask

  // The write-stream source offers the word of sector s that is the given number of beats from
  // the end (1 for the TLAST beat), and the port is ready for it
  function automatic bit beat_offered(input int s, input int from_end);
    return u_harness.g_source.u_source.sector_index == s &&
        u_harness.g_source.u_source.word_index == HOST_WORDS - from_end && s_axis_tvalid &&
        s_axis_tready;
  endfunction

  // Channel reset alone, dropped at a phase of the host period given in thousandths. The kind
  // sets the traffic around it: read (the packet on the read stream alone), write (sector arg on
  // the write port for when channel clocks), tlast (sector arg on the write port, the reset in
  // the host clock whose edge takes the beat when beats from its end, 1 for the TLAST beat itself
  // or 2 for the beat before it) or commit (a ZONE_SEL write of zone arg, when host clocks into
  // its access phase). Register addr is read in the first host clock after the reset and
  // compared with value under mask, or with early under early_mask when that read starts before
  // E3, where ZONE_STATUS still reads as before the reset.
  task automatic phase_reset(input string kind, input int arg, input int when, input int phase,
                             input string hold, input logic [31:0] addr, input logic [31:0] value,
                             input logic [31:0] mask, input logic [31:0] early,
                             input logic [31:0] early_mask);
    bit started;
    bit commit_done;
    bit packet_open;
    longint length;
    int waited;
    int commit_edge;
    bit commit_waiting;
    bit starts_early;
    reset_length(hold, length);
    if (phase < 0 || phase >= 1000) fail($sformatf("phase %0d outside the host period", phase));

    // Start the write or the commit
    if (kind == "write" || kind == "tlast") begin
      start_write(arg, started);
      if (!started) return;
      if (kind == "write") repeat (when) @(posedge clk);
    end else if (kind != "read" && kind != "commit") begin
      fail({"unknown phase reset kind ", kind});
    end
    commit_done = 1'b1;
    if (kind == "commit") begin
      commit_done = 1'b0;
      fork
        begin
          apb_write(ZONE_SEL, 32'(arg));
          note_write(32'(ZONE_SEL), 32'(arg));
          commit_edge = fall_edges;
          commit_done = 1'b1;
        end
      join_none
      while (!(psel && penable)) @(posedge host_clk);
      repeat (when) @(posedge host_clk);
    end

    // Find the host period to drop the reset in
    waited = 0;
    forever begin
      @(posedge host_clk);
      #(2 * host_half_ps * phase / 1000);
      if (kind != "tlast" || beat_offered(arg, when)) break;
      waited++;
      if (waited > BEAT_LIMIT)
        fail($sformatf("the TLAST beat of sector %0d was never offered", arg));
    end

    // Check that the traffic is part-way through
    if (filler_armed && packet_beats == 0)
      flag("no packet part-way out on the read stream at the phase reset");
    if (u_harness.g_source.u_source.word_index == 0)
      flag("no write-stream sector part-way in at the phase reset");
    $display(
        "tb_corner: %s reset at %0d/1000 of the host period for %s, %0d beats into the packet, write-stream word %0d of sector %0d%s",
        kind, phase, hold, packet_beats, u_harness.g_source.u_source.word_index,
        u_harness.g_source.u_source.sector_index, commit_done ? "" : ", ZONE_SEL write waiting");

    // Pull the channel reset alone
    if (filler_armed) filler_cut = packet_beats;
    commit_waiting = !commit_done;
    commit_edge = -1;
    rst_n = 1'b0;
    read_gate  <= 1'b0;
    write_gate <= 1'b0;

    // Offer nothing after a TLAST beat taken at the first edge, so that the next sector cannot
    // start at the second edge, where the stream still takes a beat
    if (kind == "tlast" && when == 1) source_hold = 1'b1;
    #(length);
    packet_open = packet_beats != 0;
    rst_n = 1'b1;
    if (fall_on_edge) fail("the phase reset fell in the time step of a host clock edge");
    starts_early = fall_edges >= 0 && fall_edges < 2;

    // Access the registers and both streams in the first host clock after it. A ZONE_SEL write
    // still waiting at the release holds the APB bus, so it is waited for instead.
    if (commit_done) begin
      fork
        first_read(addr[APB_ADDR_W-1:0], starts_early ? early : value,
                   starts_early ? early_mask : mask, 1'b1);
        first_beats(packet_open);
      join
    end else begin
      $display("tb_corner: the ZONE_SEL write still waits at the release");
      first_beats(packet_open);
      while (!commit_done) @(posedge host_clk);
      $display("tb_corner: the ZONE_SEL write completed after the release, at E%0d", commit_edge);
    end
    if (commit_waiting)
      $display("tb_corner: the ZONE_SEL write waiting at the fall completed at E%0d", commit_edge);
    while (fall_edges >= 0 && fall_edges < 2) @(posedge host_clk);
    source_hold = 1'b0;
    if (kind == "write" || kind == "tlast") check_write(arg, 1'b1);
  endtask

  // Wait until a packet has the given number of beats out
  task automatic wait_beats(input int beats);
    int waited;
    waited = 0;
    while (packet_beats < beats) begin
      @(posedge host_clk);
      waited++;
      if (waited > BEAT_LIMIT) fail($sformatf("no packet reached %0d beats", beats));
    end
  endtask

  // Wait for every expected record
  task automatic drain();
    int waited;
    waited = 0;
    while (!sink_all_seen && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!sink_all_seen) flag($sformatf("%0d records seen after %0d clocks", sink_records, waited));
    else $display("tb_corner: %0d records checked", sink_records);
  endtask

  // Run the step file
  task automatic run_steps();
    int fd;
    string op;
    string text;
    int arg[3];
    logic [31:0] addr;
    logic [31:0] value;
    logic [31:0] mask;
    int steps;
    fd = $fopen({vec, "/steps_", BUILD, ".txt"}, "r");
    if (fd == 0) fail("cannot open the step file");
    steps = 0;
    forever begin
      if ($fscanf(fd, "%s", op) != 1) fail("the step file has no end step");
      steps++;
      if (op == "end") begin
        break;
      end else if (op == "apb") begin
        if ($fscanf(fd, "%s", text) != 1) fail("bad apb step");
        run_apb_script({vec, "/apb_", BUILD, "_", text, ".txt"});
      end else if (op == "records") begin
        if ($fscanf(fd, "%s", text) != 1) fail("bad records step");
        u_harness.u_sink.load({vec, "/records_", BUILD, "_", text, ".txt"});
      end else if (op == "clock") begin
        if ($fscanf(fd, "%d", arg[0]) != 1) fail("bad clock step");
        @(negedge clk);
        clk_half_ps = arg[0];
        $display("tb_corner: channel clock half period %0d ps", clk_half_ps);
      end else if (op == "stall") begin
        if ($fscanf(fd, "%d", arg[0]) != 1) fail("bad stall step");
        sink_stall = arg[0] != 0;
      end else if (op == "read") begin
        if ($fscanf(fd, "%d", arg[0]) != 1 || arg[0] >= wave_count) fail("bad read step");
        read_sector(arg[0], -1);
      end else if (op == "read_pulse") begin
        if ($fscanf(fd, "%d %d", arg[0], arg[1]) != 2 || arg[0] >= wave_count)
          fail("bad read_pulse step");
        read_sector(arg[0], arg[1]);
      end else if (op == "write") begin
        if ($fscanf(fd, "%d", arg[0]) != 1 || arg[0] >= sector_count) fail("bad write step");
        write_sector(arg[0], 1'b0);
      end else if (op == "write_dry") begin
        if ($fscanf(fd, "%d", arg[0]) != 1 || arg[0] >= sector_count) fail("bad write_dry step");
        write_sector(arg[0], 1'b1);
      end else if (op == "write_swap") begin
        if ($fscanf(fd, "%d %s", arg[0], text) != 2 || arg[0] >= sector_count)
          fail("bad write_swap step");
        write_swap(arg[0], text);
      end else if (op == "filler") begin
        if ($fscanf(fd, "%d", arg[0]) != 1 || arg[0] >= wave_count) fail("bad filler step");
        $readmemh($sformatf("%s/rwords_%s_%0d.hex", vec, BUILD, arg[0]), filler_words);
        filler_armed = 1'b1;
        filler_cut   = 0;
        filler_kept  = -1;
      end else if (op == "wait_beats") begin
        if ($fscanf(fd, "%d", arg[0]) != 1) fail("bad wait_beats step");
        wait_beats(arg[0]);
      end else if (op == "hold_beats") begin
        if ($fscanf(fd, "%d", arg[0]) != 1) fail("bad hold_beats step");
        sink_stall = 1'b0;
        wait_beats(arg[0]);
        sink_stall = 1'b1;
      end else if (op == "phase_reset") begin
        string kind;
        string hold;
        int phase;
        logic [31:0] early;
        logic [31:0] early_mask;
        if ($fscanf(
                fd,
                "%s %d %d %d %s %h %h %h %h %h",
                kind,
                arg[0],
                arg[1],
                phase,
                hold,
                addr,
                value,
                mask,
                early,
                early_mask
            ) != 10)
          fail("bad phase_reset step");
        phase_reset(kind, arg[0], arg[1], phase, hold, addr, value, mask, early, early_mask);
      end else if (op == "drain") begin
        drain();
      end else if (op == "wait") begin
        if ($fscanf(fd, "%d", arg[0]) != 1) fail("bad wait step");
        repeat (arg[0]) @(posedge clk);
      end else if (op == "chan_reset") begin
        if ($fscanf(fd, "%d %s %h %h %h", arg[0], text, addr, value, mask) != 5)
          fail("bad chan_reset step");
        chan_reset(arg[0], text, addr, value, mask);
      end else if (op == "write_cut") begin
        string kind;
        bit started;
        if ($fscanf(
                fd, "%d %d %s %d %s %h %h %h", arg[0], arg[1], kind, arg[2], text, addr, value, mask
            ) != 8 || arg[0] >= sector_count)
          fail("bad write_cut step");
        $display("tb_corner: writing sector %0d, %s reset after %0d clocks", arg[0], kind, arg[1]);
        start_write(arg[0], started);
        if (started) begin
          repeat (arg[1]) @(posedge clk);
          if (!wd_valid) flag($sformatf("sector %0d ended before the reset", arg[0]));
          if (kind == "host") begin
            write_gate <= 1'b0;
            host_reset(arg[2], text, addr, value, mask);
          end else begin
            chan_reset(arg[2], text, addr, value, mask);
          end
          check_write(arg[0], 1'b1);
        end
      end else if (op == "enable") begin
        if ($fscanf(fd, "%d", arg[0]) != 1) fail("bad enable step");
        source_enable = arg[0] != 0;
      end else if (op == "read_host_reset") begin
        if ($fscanf(
                fd, "%d %d %d %h %h %h", arg[0], arg[1], arg[2], addr, value, mask
            ) != 6 || arg[0] >= wave_count)
          fail("bad read_host_reset step");
        read_host_reset(arg[0], arg[1], arg[2], addr, value, mask);
      end else if (op == "write_host_reset") begin
        int held;
        if ($fscanf(
                fd, "%d %d %d %d %h %h %h", arg[0], arg[1], arg[2], held, addr, value, mask
            ) != 7 || arg[0] >= sector_count)
          fail("bad write_host_reset step");
        write_host_reset(arg[0], arg[1], arg[2], held, addr, value, mask);
      end else if (op == "host_reset_offer") begin
        if ($fscanf(fd, "%d", arg[0]) != 1) fail("bad host_reset_offer step");
        host_reset_offer(arg[0]);
      end else if (op == "host_reset") begin
        if ($fscanf(fd, "%d %s %h %h %h", arg[0], text, addr, value, mask) != 5)
          fail("bad host_reset step");
        host_reset(arg[0], text, addr, value, mask);
      end else if (op == "chan_reset_apb") begin
        if ($fscanf(fd, "%d %s %d", arg[0], text, arg[1]) != 3) fail("bad chan_reset_apb step");
        chan_reset_apb(arg[0], text, arg[1]);
      end else if (op == "host_commit") begin
        if ($fscanf(fd, "%d %d %d %s", arg[0], arg[1], arg[2], text) != 4)
          fail("bad host_commit step");
        host_commit(arg[0], arg[1], arg[2], text);
      end else begin
        fail({"unknown step ", op});
      end
    end
    $fclose(fd);
    $display("tb_corner: ran %0d steps", steps);
  endtask

  initial begin
    errors = 0;
    watchdog = 0;
    // Enter both resets by a falling edge, so that a random start is cleared before the first
    // clock
    rst_n = 1'b1;
    host_rst_n = 1'b1;
    host_rst_n_before = 1'b1;
    #1ps;
    rst_n = 1'b0;
    host_rst_n = 1'b0;
    read_gate = 1'b0;
    write_gate = 1'b0;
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
    source_enable = 1'b1;
    source_hold = 1'b0;
    source_keep = 1'b0;
    valid_bursts = 0;
    dry_start = 1'b0;
    filler_armed = 1'b0;
    filler_cut = 0;
    start_phase = 0;
    start_phase_known = 1'b0;

    if (!$value$plusargs("vec=%s", vec)) fail("no +vec=<dir>");
    $display("tb_corner: clock half periods %0d and %0d ps", clk_half_ps, host_half_ps);
    read_tables();
    u_harness.g_source.u_source.load({vec, "/source_", BUILD, ".txt"});

    // Release the host first, then the channel
    repeat (10) @(posedge host_clk);
    host_rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge host_clk);
    clear_reader_words();
    repeat (FILL_CLOCKS) @(posedge clk);

    run_steps();

    repeat (20) @(posedge host_clk);
    errors += sink_errors + source_errors + edge_errors;
    $display("tb_corner: %0d records checked, %0d write sectors sent, %0d dropped by host reset",
             sink_records, source_sent, source_dropped);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("tb_corner failed");
    end
    $finish;
  end

endmodule

/* verilator lint_on BLKSEQ */
