// Write-path testbench

`timescale 1ns / 1ps

module tb_wr;
  import dsg_pkg::*;

  localparam dsg_cfg_t CFG = DSG_BUILD;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned MAX_BITS = 40000;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic host_clk = 1'b0;
  logic rst_n = 1'b1;
  logic host_rst_n = 1'b1;
  logic chan_xing_rst_n = 1'b1;
  logic host_xing_rst_n = 1'b1;

  // Enter reset by a falling edge, so that the registers that hold the stream
  // and the status low are cleared before the first clock
  initial begin
    #1ps;
    rst_n = 1'b0;
    host_rst_n = 1'b0;
    chan_xing_rst_n = 1'b0;
    host_xing_rst_n = 1'b0;
  end

  always #1.0 clk = ~clk;
  always #1.5 host_clk = ~host_clk;

  dsg_set_t                                   set;
  logic                                       write_gate = 1'b0;
  logic                                       read_gate = 1'b0;
  logic                                       zone_busy = 1'b0;
  logic                                       wd_valid;
  logic           [ LANES-1:0]                wd_nrz;
  logic           [ LANES-1:0][PRECOMP_W-1:0] wd_precomp;
  logic                                       idle;
  logic                                       status_valid;
  dsg_wr_status_t                             status;
  logic                                       s_axis_tvalid = 1'b0;
  logic                                       s_axis_tready;
  logic           [AXIS_W-1:0]                s_axis_tdata = '0;
  logic                                       s_axis_tlast = 1'b0;

  dsg_wr #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .chan_xing_rst_n(chan_xing_rst_n),
      .set            (set),
      .write_gate     (write_gate),
      .read_gate      (read_gate),
      .zone_busy      (zone_busy),
      .srv_hold       (1'b0),
      .wd_valid       (wd_valid),
      .wd_nrz         (wd_nrz),
      .wd_precomp     (wd_precomp),
      .idle           (idle),
      .status_valid   (status_valid),
      .status         (status),
      .host_clk       (host_clk),
      .host_rst_n     (host_rst_n),
      .host_xing_rst_n(host_xing_rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tlast   (s_axis_tlast)
  );

  string                 vec;
  int                    errors = 0;
  int                    sector_bits;
  logic           [31:0] words            [HOST_WORDS];
  logic                  exp_bits         [  MAX_BITS];
  logic           [ 3:0] exp_codes        [  MAX_BITS];
  logic                  got_bits         [         $];
  logic           [ 3:0] got_codes        [         $];
  dsg_wr_status_t        last_status;
  int                    status_count = 0;
  int unsigned           cycles = 0;

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("tb_wr: watchdog after %0d clocks", cycles);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // Capture the write port
  always @(posedge clk) begin
    if (wd_valid) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        got_bits.push_back(wd_nrz[lane]);
        got_codes.push_back(wd_precomp[lane]);
      end
    end
    if (status_valid) begin
      last_status  <= status;
      status_count <= status_count + 1;
    end
  end

  // Load one sector's vectors
  task automatic load_sector(input int sector);
    string name;
    name = $sformatf("%s/wr_words_%0d.hex", vec, sector);
    $readmemh(name, words);
    name = $sformatf("%s/wr_bits_%0d.bin", vec, sector);
    $readmemb(name, exp_bits);
    name = $sformatf("%s/wr_pc_%0d.hex", vec, sector);
    $readmemh(name, exp_codes);
  endtask

  // Drive the write stream from a request, with random gaps
  logic host_busy = 1'b0;
  int   host_index;
  int   host_end;
  int   host_last_at;
  int   host_gap;

  always @(posedge host_clk) begin
    if (host_busy && (!s_axis_tvalid || s_axis_tready)) begin
      int next;
      next = host_index + ((s_axis_tvalid && s_axis_tready) ? 1 : 0);
      host_index <= next;
      if (next >= host_end) begin
        s_axis_tvalid <= 1'b0;
        s_axis_tlast  <= 1'b0;
        host_busy     <= 1'b0;
      end else if (($urandom % 100) < host_gap) begin
        s_axis_tvalid <= 1'b0;
      end else begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= (next < int'(HOST_WORDS)) ? words[next] : 32'hDEAD0000 + next;
        s_axis_tlast  <= (next == host_last_at);
      end
    end
  end

  task automatic send(input int first, input int count, input int last_at, input int gap_percent);
    @(posedge host_clk);
    host_index   <= first;
    host_end     <= first + count;
    host_last_at <= last_at;
    host_gap     <= gap_percent;
    host_busy    <= 1'b1;
    @(posedge host_clk);
  endtask

  task automatic wait_sent();
    while (host_busy) @(posedge host_clk);
  endtask

  // Raise the gate, wait for the sector's status, lower the gate
  task automatic write_sector(input int drop_after);
    int start_count;
    start_count = status_count;
    got_bits.delete();
    got_codes.delete();
    @(posedge clk);
    write_gate <= 1'b1;
    if (drop_after > 0) begin
      repeat (drop_after) @(posedge clk);
      write_gate <= 1'b0;
    end
    while (status_count == start_count) @(posedge clk);
    write_gate <= 1'b0;
    repeat (8) @(posedge clk);
  endtask

  // Compare the captured bits, allowing zeros from a word boundary on
  task automatic check_sector(input string label, input int zero_from, input int stop_at);
    int limit;
    int header;
    int first_zero;
    header = set.zone.preamble_len + set.zone.gap_len + 2 * 24;
    limit  = (stop_at > 0) ? stop_at : sector_bits;
    if (stop_at == 0 && got_bits.size() != sector_bits) begin
      $display("tb_wr: %s wrote %0d bits, expected %0d", label, got_bits.size(), sector_bits);
      errors++;
      return;
    end
    if (stop_at > 0 && got_bits.size() > stop_at) begin
      $display("tb_wr: %s wrote %0d bits after the gate fell, at most %0d expected", label,
               got_bits.size(), stop_at);
      errors++;
    end
    first_zero = -1;
    for (int i = 0; i < got_bits.size() && i < limit; i++) begin
      if (zero_from >= 0 && first_zero < 0 && i >= header && ((i - header) % 32) == 0) begin
        bit rest_zero;
        rest_zero = 1'b1;
        for (int j = i; j < got_bits.size(); j++) begin
          if (got_bits[j] != 1'b0) rest_zero = 1'b0;
        end
        if (rest_zero && i >= zero_from) first_zero = i;
      end
      if (first_zero < 0 && got_bits[i] !== exp_bits[i]) begin
        $display("tb_wr: %s bit %0d is %0b, expected %0b", label, i, got_bits[i], exp_bits[i]);
        errors++;
        return;
      end
      if (first_zero < 0 && i < sector_bits - 1 && i > 0 && got_codes[i] !== exp_codes[i]
          && zero_from < 0 && stop_at == 0) begin
        $display("tb_wr: %s precomp of bit %0d is %0h, expected %0h", label, i, got_codes[i],
                 exp_codes[i]);
        errors++;
        return;
      end
    end
    if (zero_from >= 0 && first_zero < 0) begin
      $display("tb_wr: %s shows no zero fill", label);
      errors++;
    end
    $display("tb_wr: %s checked, %0d bits%s", label, got_bits.size(), first_zero >= 0 ? $sformatf
             (", zeros from bit %0d", first_zero) : "");
  endtask

  task automatic expect_status(input string label, input dsg_wr_status_t want);
    if (last_status !== want) begin
      $display("tb_wr: %s status %b, expected %b", label, last_status, want);
      errors++;
    end
  endtask

  // Check the precompensation codes of the last whole sector
  task automatic check_codes(input string label);
    for (int i = 0; i < sector_bits; i++) begin
      if (got_codes[i] !== exp_codes[i]) begin
        $display("tb_wr: %s precomp of bit %0d is %0h, expected %0h", label, i, got_codes[i],
                 exp_codes[i]);
        errors++;
        return;
      end
    end
  endtask

  task automatic normal_sector(input int sector, input int gap_percent);
    string label;
    label = $sformatf("sector %0d", sector);
    load_sector(sector);
    send(0, HOST_WORDS, HOST_WORDS - 1, gap_percent);
    repeat (40) @(posedge host_clk);
    write_sector(0);
    wait_sent();
    check_sector(label, -1, 0);
    check_codes(label);
    expect_status(
        label, '{done: 1'b1, underrun: 1'b0, gate_drop: 1'b0, bad_last: 1'b0, refused: 1'b0});
  endtask

  task automatic apply_resets(input bit channel, input bit host, input int length);
    if (channel) rst_n <= 1'b0;
    if (host) host_rst_n <= 1'b0;
    chan_xing_rst_n <= 1'b0;
    host_xing_rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    if (s_axis_tready) begin
      $display("tb_wr: TREADY high while the channel is in reset");
      errors++;
    end
    rst_n <= 1'b1;
    host_rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    chan_xing_rst_n <= 1'b1;
    @(posedge host_clk);
    host_xing_rst_n <= 1'b1;
  endtask

  initial begin
    int fd;
    int scanned;
    int setup_pre;
    int setup_gap;
    int setup_sm;
    logic [31:0] setup_sm1;
    logic [31:0] setup_sm2;
    logic [3:0] pc[8];
    int early_count;

    if (!$value$plusargs("vec=%s", vec)) begin
      $display("tb_wr: +vec=<dir> missing");
      $display("TEST FAILED");
      $fatal(1);
    end
    fd = $fopen({vec, "/wr_setup.txt"}, "r");
    if (fd == 0) begin
      $display("tb_wr: cannot open the setup file");
      $display("TEST FAILED");
      $fatal(1);
    end
    scanned = $fscanf(
        fd,
        "%d %d %d %h %h %h %h %h %h %h %h %h %h %d",
        setup_pre,
        setup_gap,
        setup_sm,
        setup_sm1,
        setup_sm2,
        pc[0],
        pc[1],
        pc[2],
        pc[3],
        pc[4],
        pc[5],
        pc[6],
        pc[7],
        sector_bits
    );
    $fclose(fd);
    if (scanned != 14) begin
      $display("tb_wr: setup file unreadable");
      $display("TEST FAILED");
      $fatal(1);
    end

    set = '0;
    set.valid = 1'b1;
    set.zone.preamble_len = 10'(setup_pre);
    set.zone.gap_len = 11'(setup_gap);
    set.glb.sm_len = 6'(setup_sm);
    set.glb.sm1 = setup_sm1;
    set.glb.sm2 = setup_sm2;
    for (int k = 0; k < 8; k++) set.zone.precomp[k] = pc[k];

    $display("tb_wr: %0d lanes, sector of %0d bits", LANES, sector_bits);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    host_rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    chan_xing_rst_n <= 1'b1;
    host_xing_rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Two sectors, the second with a bursty host
    normal_sector(0, 0);
    normal_sector(1, 40);

    // The host stalls mid-sector
    load_sector(2);
    send(0, 300, HOST_WORDS - 1, 0);
    repeat (40) @(posedge host_clk);
    write_sector(0);
    wait_sent();
    send(300, HOST_WORDS - 300, HOST_WORDS - 1, 0);
    wait_sent();
    check_sector("underrun sector", 0, 0);
    expect_status(
        "underrun sector",
        '{done: 1'b1, underrun: 1'b1, gate_drop: 1'b0, bad_last: 1'b0, refused: 1'b0});
    normal_sector(3, 10);

    // TLAST early
    load_sector(4);
    send(0, 500, 499, 0);
    repeat (40) @(posedge host_clk);
    write_sector(0);
    wait_sent();
    check_sector("early TLAST sector", 0, 0);
    expect_status(
        "early TLAST sector",
        '{done: 1'b1, underrun: 1'b0, gate_drop: 1'b0, bad_last: 1'b1, refused: 1'b0});
    normal_sector(5, 0);

    // TLAST missing, five stray words follow
    load_sector(6);
    send(0, HOST_WORDS + 5, HOST_WORDS + 4, 0);
    repeat (40) @(posedge host_clk);
    write_sector(0);
    wait_sent();
    check_sector("missing TLAST sector", -1, 0);
    expect_status(
        "missing TLAST sector",
        '{done: 1'b1, underrun: 1'b0, gate_drop: 1'b0, bad_last: 1'b1, refused: 1'b0});
    normal_sector(7, 0);

    // The gate falls mid-sector
    load_sector(8);
    send(0, HOST_WORDS, HOST_WORDS - 1, 0);
    repeat (40) @(posedge host_clk);
    write_sector(2000);
    wait_sent();
    check_sector("dropped-gate sector", -1, 2000 * LANES);
    expect_status(
        "dropped-gate sector",
        '{done: 1'b1, underrun: 1'b0, gate_drop: 1'b1, bad_last: 1'b0, refused: 1'b0});
    normal_sector(9, 0);

    // Refused gates take nothing from the stream
    load_sector(10);
    send(0, HOST_WORDS, HOST_WORDS - 1, 0);
    repeat (40) @(posedge host_clk);
    read_gate <= 1'b1;
    write_sector(0);
    expect_status(
        "gate with the read gate high",
        '{done: 1'b0, underrun: 1'b0, gate_drop: 1'b0, bad_last: 1'b0, refused: 1'b1});
    read_gate <= 1'b0;
    zone_busy <= 1'b1;
    write_sector(0);
    expect_status(
        "gate during a commit",
        '{done: 1'b0, underrun: 1'b0, gate_drop: 1'b0, bad_last: 1'b0, refused: 1'b1});
    zone_busy <= 1'b0;
    set.valid <= 1'b0;
    write_sector(0);
    expect_status(
        "gate without a zone set",
        '{done: 1'b0, underrun: 1'b0, gate_drop: 1'b0, bad_last: 1'b0, refused: 1'b1});
    set.valid <= 1'b1;
    write_sector(0);
    wait_sent();
    check_sector("sector after refusals", -1, 0);
    check_codes("sector after refusals");

    // Channel reset while a sector is being received
    load_sector(11);
    send(0, HOST_WORDS, HOST_WORDS - 1, 0);
    repeat (200) @(posedge host_clk);
    apply_resets(1'b1, 1'b0, 20);
    wait_sent();
    normal_sector(12, 0);

    // Host reset alone, then a sector
    apply_resets(1'b0, 1'b1, 10);
    normal_sector(13, 0);

    // A gate refused before the status crossing leaves reset is still reported
    set.valid <= 1'b0;
    rst_n <= 1'b0;
    chan_xing_rst_n <= 1'b0;
    host_xing_rst_n <= 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    early_count = status_count;
    write_gate <= 1'b1;
    repeat (8) @(posedge clk);
    write_gate <= 1'b0;
    repeat (4) @(posedge clk);
    if (status_count != early_count) begin
      $display("tb_wr: status sent while the crossing is in reset");
      errors++;
    end
    chan_xing_rst_n <= 1'b1;
    @(posedge host_clk);
    host_xing_rst_n <= 1'b1;
    repeat (8) @(posedge clk);
    if (status_count != early_count + 1) begin
      $display("tb_wr: gate before the crossing release gave %0d statuses, expected 1",
               status_count - early_count);
      errors++;
    end
    expect_status(
        "gate before the crossing release",
        '{done: 1'b0, underrun: 1'b0, gate_drop: 1'b0, bad_last: 1'b0, refused: 1'b1});
    set.valid <= 1'b1;
    normal_sector(0, 0);

    // The next gate rises while the rest of an underrun sector is discarded
    load_sector(2);
    send(0, 300, HOST_WORDS - 1, 0);
    repeat (40) @(posedge host_clk);
    write_sector(0);
    wait_sent();
    check_sector("underrun before the overlap", 0, 0);
    fork
      write_sector(0);
      begin
        repeat (4) @(posedge clk);
        send(300, HOST_WORDS - 300, HOST_WORDS - 1, 0);
        wait_sent();
        send(0, HOST_WORDS, HOST_WORDS - 1, 0);
        wait_sent();
      end
    join
    check_sector("sector during the discard", 0, 0);
    expect_status(
        "sector during the discard",
        '{done: 1'b1, underrun: 1'b1, gate_drop: 1'b0, bad_last: 1'b0, refused: 1'b0});
    normal_sector(3, 0);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("tb_wr: %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
