// Crossing and reset bridge testbench

module tb_cdc;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned BUNDLE_W = 24;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // Clocks with periods in picoseconds
  int unsigned chan_half = 1111;
  int unsigned host_half = 1111;
  logic        clk = 1'b0;
  logic        host_clk = 1'b0;

  always begin
    #(chan_half) clk = ~clk;
  end

  always begin
    #(host_half) host_clk = ~host_clk;
  end

  int unsigned errors = 0;
  int unsigned cycles = 0;

  always @(posedge host_clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d host clocks", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Reset bridge
  logic rst_n = 1'b0;
  logic host_rst_n = 1'b0;
  logic chan_rst_n;
  logic host_core_rst_n;
  logic chan_xing_rst_n;
  logic host_xing_rst_n;
  logic host_chan_reset;

  dsg_reset_bridge u_bridge (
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

  // FIFO from the channel clock to the host clock, reset by the crossing resets
  logic             wr_valid = 1'b0;
  logic             wr_ready;
  logic [WIDTH-1:0] wr_data = '0;
  logic             rd_valid;
  logic             rd_ready = 1'b0;
  logic [WIDTH-1:0] rd_data;

  dsg_cdc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .wr_clk  (clk),
      .wr_rst_n(chan_xing_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (host_clk),
      .rd_rst_n(host_xing_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data)
  );

  // Bundle from the host clock to the channel clock
  logic                send = 1'b0;
  logic [BUNDLE_W-1:0] send_data = '0;
  logic                busy;
  logic                bundle_valid;
  logic [BUNDLE_W-1:0] bundle_data;

  dsg_cdc_bundle #(
      .WIDTH(BUNDLE_W)
  ) u_bundle (
      .src_clk  (host_clk),
      .src_rst_n(host_xing_rst_n),
      .send     (send),
      .send_data(send_data),
      .busy     (busy),
      .dst_clk  (clk),
      .dst_rst_n(chan_xing_rst_n),
      .valid    (bundle_valid),
      .data     (bundle_data)
  );

  // Random traffic controls
  int unsigned             write_percent = 0;
  int unsigned             read_percent = 0;
  bit                      writer_on = 1'b0;
  bit                      reader_on = 1'b0;
  int unsigned             written = 0;
  int unsigned             read_count = 0;
  logic        [WIDTH-1:0] expect_data = '0;
  bit                      saw_full = 1'b0;
  bit                      saw_empty = 1'b0;

  // Drive the write side, holding a word until it is taken
  always @(posedge clk) begin
    if (!chan_xing_rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      if (wr_valid && wr_ready) begin
        written <= written + 1;
        wr_data <= wr_data + 1'b1;
      end
      if (!wr_valid || wr_ready) begin
        wr_valid <= writer_on && ($urandom_range(99) < write_percent);
      end
      if (wr_valid && !wr_ready) begin
        saw_full <= 1'b1;
      end
    end
  end

  // Take and check words on the read side
  always @(posedge host_clk) begin
    if (host_xing_rst_n) begin
      if (rd_valid && rd_ready) begin
        if (rd_data !== expect_data) begin
          fail($sformatf("FIFO word %0d: got %h, expected %h", read_count, rd_data, expect_data));
        end
        expect_data <= expect_data + 1'b1;
        read_count  <= read_count + 1;
      end
      if (!rd_valid && rd_ready && reader_on) begin
        saw_empty <= 1'b1;
      end
      rd_ready <= reader_on && ($urandom_range(99) < read_percent);
    end else begin
      rd_ready <= 1'b0;
    end
  end

  // Never more words inside than the storage and the output register
  always @(posedge host_clk) begin
    if (host_xing_rst_n && chan_xing_rst_n && written > read_count + DEPTH + 1) begin
      fail($sformatf("FIFO holds %0d words", written - read_count));
    end
  end

  // Bundle sender and receiver
  bit                         bundle_on = 1'b0;
  int unsigned                bundles_sent = 0;
  int unsigned                bundles_taken = 0;
  logic        [BUNDLE_W-1:0] bundle_log        [$];

  always @(posedge host_clk) begin
    send <= 1'b0;
    if (host_xing_rst_n && bundle_on && !busy && !send && $urandom_range(3) == 0) begin
      send      <= 1'b1;
      send_data <= BUNDLE_W'($urandom);
    end
    if (send && !busy && host_xing_rst_n) begin
      bundle_log.push_back(send_data);
      bundles_sent <= bundles_sent + 1;
    end
  end

  always @(posedge clk) begin
    if (chan_xing_rst_n && bundle_valid) begin
      if (bundle_log.size() == 0) begin
        fail("bundle arrived that was never sent");
      end else begin
        if (bundle_data !== bundle_log[0]) begin
          fail($sformatf(
               "bundle %0d: got %h, expected %h", bundles_taken, bundle_data, bundle_log[0]));
        end
        void'(bundle_log.pop_front());
      end
      bundles_taken <= bundles_taken + 1;
    end
  end

  // Reset event monitors
  bit chan_core_seen = 1'b0;
  bit host_core_seen = 1'b0;
  bit chan_xing_seen = 1'b0;
  bit host_xing_seen = 1'b0;
  bit host_chan_seen = 1'b0;

  always @(negedge chan_rst_n) chan_core_seen = 1'b1;
  always @(negedge host_core_rst_n) host_core_seen = 1'b1;
  always @(negedge chan_xing_rst_n) chan_xing_seen = 1'b1;
  always @(negedge host_xing_rst_n) host_xing_seen = 1'b1;
  always @(posedge host_chan_reset) host_chan_seen = 1'b1;

  // Both FIFO ends start empty whenever either end leaves reset
  always @(posedge chan_xing_rst_n) begin
    if (u_fifo.wr_bin !== '0 || u_fifo.rd_bin !== '0 || u_fifo.rd_valid !== 1'b0) begin
      fail("FIFO pointers not empty when the channel end left reset");
    end
  end

  always @(posedge host_xing_rst_n) begin
    if (u_fifo.wr_bin !== '0 || u_fifo.rd_bin !== '0 || u_fifo.rd_valid !== 1'b0) begin
      fail("FIFO pointers not empty when the host end left reset");
    end
    if (host_chan_reset && !host_chan_seen) begin
      fail("host_chan_reset high without a channel reset");
    end
  end

  // Check that the host end follows the channel end
  // A host reset clears both ends at once. A channel reset alone reaches the host end at
  // the second rising edge of host_clk after it, and never between host edges.
  always @(negedge chan_xing_rst_n) begin
    if (!host_rst_n) begin
      #1;
      if (host_xing_rst_n) fail("channel end of the crossings reset alone by a host reset");
    end else begin
      repeat (2) @(posedge host_clk);
      #1;
      if (host_xing_rst_n) fail("host end not reset by the second host edge after a channel reset");
    end
  end

  always @(negedge host_xing_rst_n) begin
    #1;
    if (chan_xing_rst_n) fail("host end of the crossings reset alone");
  end

  // Steps of the test
  task automatic wait_host(input int unsigned count);
    repeat (count) @(posedge host_clk);
  endtask

  task automatic wait_quiet();
    int unsigned guard = 0;
    while (!(chan_xing_rst_n && host_xing_rst_n && chan_rst_n && host_core_rst_n &&
             !host_chan_reset)) begin
      @(posedge host_clk);
      guard++;
      if (guard > 1000) begin
        fail("resets never released");
        break;
      end
    end
    wait_host(4);
  endtask

  task automatic clear_seen();
    chan_core_seen = 1'b0;
    host_core_seen = 1'b0;
    chan_xing_seen = 1'b0;
    host_xing_seen = 1'b0;
    host_chan_seen = 1'b0;
  endtask

  task automatic restart_stream();
    written = 0;
    read_count = 0;
    wr_data = '0;
    expect_data = '0;
  endtask

  task automatic drain(input string label);
    int unsigned guard = 0;
    writer_on = 1'b0;
    reader_on = 1'b1;
    read_percent = 100;
    while (read_count != written || wr_valid) begin
      @(posedge host_clk);
      guard++;
      if (guard > 20000) begin
        fail($sformatf("%s: FIFO did not drain, %0d written, %0d read", label, written, read_count
             ));
        break;
      end
    end
    wait_host(8);
    if (rd_valid) fail($sformatf("%s: FIFO not empty after drain", label));
  endtask

  task automatic run_traffic(input string label, input int unsigned chan_ps,
                             input int unsigned host_ps, input int unsigned words);
    int unsigned guard = 0;
    chan_half = chan_ps / 2;
    host_half = host_ps / 2;
    saw_full  = 1'b0;
    saw_empty = 1'b0;
    restart_stream();
    writer_on = 1'b1;
    reader_on = 1'b1;
    bundle_on = 1'b1;
    while (read_count < words) begin
      if (guard % 300 == 0) begin
        write_percent = $urandom_range(100, 10);
        read_percent  = (guard % 900 == 0) ? 2 : $urandom_range(100, 10);
      end
      @(posedge host_clk);
      guard++;
      if (guard > 100000) begin
        fail($sformatf("%s: traffic stalled at %0d words", label, read_count));
        break;
      end
    end
    bundle_on = 1'b0;
    drain(label);
    wait_host(40);
    if (bundles_sent != bundles_taken) begin
      fail($sformatf("%s: %0d bundles sent, %0d taken", label, bundles_sent, bundles_taken));
    end
    if (!saw_full) fail($sformatf("%s: FIFO never full", label));
    if (!saw_empty) fail($sformatf("%s: FIFO never empty", label));
    $display("%s: %0d words in order, %0d bundles, full and empty seen", label, read_count,
             bundles_taken);
  endtask

  // Fill to full with the reader stopped, count what was accepted
  task automatic fill_check(input string label);
    int unsigned guard = 0;
    restart_stream();
    reader_on = 1'b0;
    writer_on = 1'b1;
    write_percent = 100;
    wait_host(200);
    if (written != DEPTH + 1) begin
      fail($sformatf("%s: full after %0d words, expected %0d", label, written, DEPTH + 1));
    end
    if (wr_ready) fail($sformatf("%s: wr_ready high when full", label));
    $display("%s: full after %0d words", label, written);
    drain(label);
  endtask

  // Pulse one reset with words left inside the FIFO
  task automatic reset_pulse(input string label, input bit host_side, input int unsigned width_ps);
    restart_stream();
    reader_on = 1'b0;
    writer_on = 1'b1;
    write_percent = 100;
    wait_host(60);
    writer_on = 1'b0;
    wait_host(4);
    clear_seen();
    if (host_side) begin
      host_rst_n = 1'b0;
      #(width_ps);
      host_rst_n = 1'b1;
    end else begin
      rst_n = 1'b0;
      #(width_ps);
      rst_n = 1'b1;
    end
    wait_quiet();
    if (!chan_core_seen) fail($sformatf("%s: channel core reset not seen", label));
    if (!chan_xing_seen) fail($sformatf("%s: channel crossing reset not seen", label));
    if (!host_xing_seen) fail($sformatf("%s: host crossing reset not seen", label));
    if (host_side) begin
      if (!host_core_seen) fail($sformatf("%s: host core reset not seen", label));
      if (host_chan_seen) fail($sformatf("%s: host reset reported as a channel reset", label));
    end else begin
      if (host_core_seen) fail($sformatf("%s: channel reset reached the host core", label));
      if (!host_chan_seen) fail($sformatf("%s: host never learned of the channel reset", label));
    end
    if (rd_valid || !wr_ready) fail($sformatf("%s: FIFO not empty after reset", label));
    restart_stream();
    writer_on = 1'b1;
    reader_on = 1'b1;
    write_percent = 70;
    read_percent = 70;
    wait_host(300);
    drain(label);
    if (read_count == 0) fail($sformatf("%s: no traffic after reset", label));
    $display("%s: pulse of %0d ps seen on both sides, %0d words in order after release", label,
             width_ps, read_count);
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    $display("tb_cdc: start");
    chan_half = 1111;
    host_half = 1111;
    #10000;
    rst_n = 1'b1;
    host_rst_n = 1'b1;
    wait_quiet();

    // FIFO and bundle at several clock ratios
    run_traffic("equal clocks", 2222, 2222, 600);
    run_traffic("slow channel", 8888, 2222, 400);
    run_traffic("slow host", 2222, 8000, 400);
    run_traffic("near clocks", 2222, 2500, 600);
    run_traffic("mid clocks", 4444, 3000, 600);
    fill_check("fill, fast write");
    chan_half = 4444;
    host_half = 1111;
    fill_check("fill, slow write");

    // Short host reset with a slow channel clock
    chan_half = 4444;
    host_half = 1111;
    reset_pulse("host pulse of one host clock", 1'b1, 2222);
    reset_pulse("host pulse far shorter than clk", 1'b1, 300);

    // Short channel reset with a slow host clock
    chan_half = 1111;
    host_half = 4000;
    reset_pulse("channel pulse of one clk", 1'b0, 2222);
    reset_pulse("channel pulse far shorter than host_clk", 1'b0, 300);

    // Both together
    chan_half = 2000;
    host_half = 1500;
    restart_stream();
    clear_seen();
    rst_n = 1'b0;
    #700;
    host_rst_n = 1'b0;
    #300;
    rst_n = 1'b1;
    #200;
    host_rst_n = 1'b1;
    wait_quiet();
    if (!(chan_core_seen && host_core_seen && chan_xing_seen && host_xing_seen)) begin
      fail("overlapping resets not seen in both domains");
    end
    run_traffic("after overlapping resets", 4000, 3000, 300);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_cdc failed");
    end
    $finish;
  end

endmodule
