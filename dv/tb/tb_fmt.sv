// Output formatter testbench

`timescale 1ns / 1ps

module tb_fmt;
  import dsg_pkg::*;

  localparam int unsigned SECTORS = 4;
  localparam int unsigned WATCHDOG = 3_000_000;

  // Clocks at the ratio of each phase
  realtime chan_half = 1.111;
  realtime host_half = 4.0;
  logic clk = 1'b0;
  logic host_clk = 1'b0;

  always #(chan_half) clk = ~clk;
  always #(host_half) host_clk = ~host_clk;

  // Resets as the reset bridge gives them
  logic                          rst_n = 1'b0;
  logic                          chan_xing_rst_n = 1'b0;
  logic                          host_rst_n = 1'b0;
  logic                          host_xing_rst_n = 1'b0;
  logic                          host_chan_reset = 1'b1;

  // Unit ports
  logic                          rec_valid;
  dsg_rec_t                      rec;
  logic                          rec_ready;
  logic                          rec_release;
  dsg_res_rd_t                   res_rd;
  logic         [RES_WORD_W-1:0] res_data;
  logic                          m_axis_tvalid;
  logic                          m_axis_tready;
  logic         [    AXIS_W-1:0] m_axis_tdata;
  logic                          m_axis_tlast;
  logic                          stat_valid;
  dsg_status_t                   stat;
  dsg_rd_info_t                  stat_rd_info;

  dsg_fmt #(
      .CFG(DSG_LARGE)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .chan_xing_rst_n(chan_xing_rst_n),
      .rec_valid      (rec_valid),
      .rec            (rec),
      .rec_ready      (rec_ready),
      .rec_release    (rec_release),
      .res_rd         (res_rd),
      .res_data       (res_data),
      .host_clk       (host_clk),
      .host_rst_n     (host_rst_n),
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

  // Vectors from the model
  logic        [RES_WORD_W-1:0] entries    [ SECTORS*RES_WORDS];
  logic        [    AXIS_W-1:0] words      [SECTORS*HOST_WORDS];
  bit                           crc_good   [           SECTORS];
  int unsigned                  errors = 0;

  task automatic fail(input string text);
    $display("tb_fmt: ERROR %s", text);
    errors++;
  endtask

  initial begin
    string vec;
    int    fd;
    int    flag;
    if (!$value$plusargs("vec=%s", vec)) begin
      $display("tb_fmt: ERROR no +vec=DIR");
      $display("TEST FAILED");
      $fatal(1);
    end
    $readmemh({vec, "/fmt_entries.hex"}, entries);
    $readmemh({vec, "/fmt_words.hex"}, words);
    fd = $fopen({vec, "/fmt_crc.txt"}, "r");
    if (fd == 0) begin
      $display("tb_fmt: ERROR cannot open the CRC flags");
      $display("TEST FAILED");
      $fatal(1);
    end
    for (int s = 0; s < SECTORS; s++) begin
      if ($fscanf(fd, "%d", flag) != 1) begin
        $display("tb_fmt: ERROR short CRC flag file");
        $display("TEST FAILED");
        $fatal(1);
      end
      crc_good[s] = flag != 0;
    end
    $fclose(fd);
  end

  // Record source in place of the buffer
  dsg_rec_t                     src_q         [$];
  int unsigned                  src_gap = 0;
  dsg_rec_t                     current;
  logic                         read_q;
  logic        [RES_WORD_W-1:0] read_word;
  int unsigned                  taken = 0;
  int unsigned                  released = 0;
  logic        [     SEQ_W-1:0] next_seq = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      src_q.delete();
      taken = 0;
      released = 0;
      read_q <= 1'b0;
    end else begin
      if (src_gap != 0) begin
        src_gap--;
      end
      if (rec_ready && rec_valid) begin
        current = src_q.pop_front();
        taken++;
        take_event(current);
        src_gap = $urandom_range(0, 20);
      end
      if (rec_release) begin
        released++;
        if (released > taken) begin
          fail($sformatf("release %0d with only %0d records taken", released, taken));
        end
      end

      // Answer each read two clocks later, and with X in every other clock
      read_q   <= res_rd.valid;
      res_data <= read_q ? read_word : 'x;
      if (res_rd.valid) begin
        if (!current.has_data || res_rd.entry != current.entry) begin
          fail($sformatf("read of entry %0d while sending entry %0d", res_rd.entry, current.entry));
        end
        read_word <= entries[32'(res_rd.entry)*RES_WORDS+32'(res_rd.addr)];
      end
    end

    // Offer the head of the queue from registers
    rec_valid <= rst_n && (src_q.size() != 0) && (src_gap == 0);
    rec <= (src_q.size() != 0) ? src_q[0] : '0;
  end

  // Expected packets, added when the formatter takes a record
  typedef struct {
    dsg_rec_t    rec;
    logic [31:0] status;
  } packet_t;

  packet_t             exp_q            [$];
  dsg_rd_info_t        info_due;
  logic         [31:0] got              [$];
  int unsigned         packets_seen = 0;
  int unsigned         aborted_seen = 0;

  function automatic logic [31:0] expected_status(input dsg_rec_t r);
    dsg_status_t st;
    bit crc;
    crc = r.has_data && crc_good[r.entry];
    st = '0;
    st.seq = r.seq;
    st.zone_id = r.zone_id;
    st.global_iters = r.global_iters;
    st.local_iters = r.local_iters;
    st.reason = r.reason;
    st.has_data = r.has_data;
    st.crc_ok = crc;
    st.converged = r.converged;
    st.partial = r.partial;
    st.sm2_framed = r.sm2_framed;
    st.sums_applied = r.sums_applied;
    st.aborted = 1'b0;
    st.error = !(r.has_data && crc && r.converged);
    return st;
  endfunction

  function automatic dsg_status_t aborted_status(input logic [SEQ_W-1:0] seq);
    dsg_status_t st;
    st = '0;
    st.seq = seq;
    st.reason = END_ABORTED;
    st.aborted = 1'b1;
    st.error = 1'b1;
    return st;
  endfunction

  task automatic take_event(input dsg_rec_t r);
    packet_t p;
    p.rec = r;
    p.status = expected_status(r);
    exp_q.push_back(p);
  endtask

  task automatic check_packet();
    packet_t     p;
    dsg_status_t st;
    int          cut;
    if (exp_q.size() == 0) begin
      fail($sformatf("unexpected packet of %0d words", got.size()));
      return;
    end
    p  = exp_q.pop_front();
    st = got[got.size()-1];
    packets_seen++;
    info_due = st.aborted ? '0 : p.rec.rd_info;
    if (st.aborted) begin
      aborted_seen++;
      if (got.size() != HOST_WORDS + 1) begin
        fail($sformatf("aborted packet of %0d words", got.size()));
      end
      if (st != aborted_status(p.rec.seq)) begin
        fail($sformatf("aborted status %08h for seq %0d", st, p.rec.seq));
      end
      cut = 0;
      while (cut < got.size() - 1 && p.rec.has_data &&
             got[cut] == words[32'(p.rec.entry)*HOST_WORDS+cut]) begin
        cut++;
      end
      for (int i = cut; i < got.size() - 1; i++) begin
        if (got[i] != '0) begin
          fail($sformatf("aborted packet word %0d is %08h, not filler", i, got[i]));
          break;
        end
      end
      $display("tb_fmt: seq %0d aborted after %0d words, filled to %0d", p.rec.seq, cut,
               got.size() - 1);
      return;
    end
    if (got[got.size()-1] != p.status) begin
      fail($sformatf("seq %0d status %08h, expected %08h", p.rec.seq, got[got.size()-1], p.status));
    end
    if (got.size() != (p.rec.has_data ? HOST_WORDS + 1 : 1)) begin
      fail($sformatf("seq %0d has %0d words", p.rec.seq, got.size()));
    end else begin
      for (int i = 0; i < got.size() - 1; i++) begin
        if (got[i] != words[32'(p.rec.entry)*HOST_WORDS+i]) begin
          fail($sformatf(
               "seq %0d word %0d is %08h, expected %08h",
               p.rec.seq,
               i,
               got[i],
               words[32'(p.rec.entry)*HOST_WORDS+i]
               ));
          break;
        end
      end
    end
    $display("tb_fmt: seq %0d, %0d words, status %08h", p.rec.seq, got.size(), got[got.size()-1]);
  endtask

  // Stream sink with random ready
  int unsigned        ready_pct = 70;
  logic        [31:0] last_status;
  bit                 stat_due = 1'b0;
  bit                 chan_reset_seen = 1'b0;
  int unsigned        packet_clocks = 0;
  int unsigned        packet_words = 0;

  always @(posedge host_clk) begin
    if (!host_rst_n) begin
      m_axis_tready <= 1'b1;
      got.delete();
      exp_q.delete();
      stat_due = 1'b0;
    end else begin
      m_axis_tready <= ($urandom_range(0, 99) < ready_pct);
      if (stat_due) begin
        if (!stat_valid || stat != last_status) begin
          fail("status copy to the registers missing");
        end else if (stat_rd_info != info_due) begin
          fail($sformatf(
               "reader status %05h with status %08h, expected %05h", stat_rd_info, stat, info_due));
        end
        stat_due = 1'b0;
      end
      if (got.size() != 0 && ready_pct == 100) begin
        packet_clocks++;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        if (got.size() != 0 && ready_pct == 100) begin
          packet_words++;
        end
        got.push_back(m_axis_tdata);
        if (m_axis_tlast) begin
          last_status = m_axis_tdata;
          stat_due = 1'b1;
          check_packet();
          got.delete();
        end else if (got.size() > HOST_WORDS) begin
          fail("packet runs past its status word");
          got.delete();
        end
      end

      // A channel reset loses every taken record that has not started out
      if (host_chan_reset && !chan_reset_seen) begin
        if (got.size() != 0 || (m_axis_tvalid && !(m_axis_tready && m_axis_tlast))) begin
          while (exp_q.size() > 1) void'(exp_q.pop_back());
        end else begin
          exp_q.delete();
        end
      end
      chan_reset_seen = host_chan_reset;
    end
  end

  // No transfer offered while the host side is in reset
  always @(negedge host_clk) begin
    if (!host_rst_n && m_axis_tvalid) begin
      fail("TVALID high in host reset");
    end
  end

  // Stimulus
  function automatic dsg_rec_t make_record(input int unsigned sector, input bit has_data);
    dsg_rec_t r;
    r = '0;
    r.seq = next_seq;
    r.has_data = has_data;
    r.entry = ENTRY_IDX_W'(sector);
    r.reason = has_data ? END_OK : dsg_end_e'($urandom_range(1, 6));
    r.sm2_framed = 1'($urandom);
    r.converged = has_data ? ($urandom_range(0, 3) != 0) : 1'b0;
    r.partial = has_data && ($urandom_range(0, 3) == 0);
    r.sums_applied = 1'($urandom);
    r.zone_id = ZONE_IDX_W'($urandom);
    r.global_iters = ITER_W'($urandom);
    r.local_iters = ITER_W'($urandom);
    // Derive the reader status from the sequence, so that the random streams stay as they were
    r.rd_info = $bits(dsg_rd_info_t)'(32'(next_seq) * 32'h0002_9E37 + 32'h0001_2345);
    return r;
  endfunction

  task automatic queue_records(input int unsigned count);
    for (int i = 0; i < count; i++) begin
      int unsigned sector;
      bit          has_data;
      sector   = $urandom_range(0, SECTORS - 1);
      has_data = ($urandom_range(0, 4) != 0);
      src_q.push_back(make_record(sector, has_data));
      next_seq++;
    end
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while (src_q.size() != 0 || exp_q.size() != 0 || got.size() != 0 || released != taken) begin
      @(posedge clk);
      guard++;
      if (guard > 400_000) begin
        fail($sformatf(
             "stream did not drain: %0d queued, %0d expected, %0d of %0d released",
             src_q.size(),
             exp_q.size(),
             released,
             taken
             ));
        break;
      end
    end
  endtask

  task automatic wait_words(input int unsigned count);
    int unsigned guard;
    guard = 0;
    while (got.size() < count) begin
      @(posedge host_clk);
      guard++;
      if (guard > 200_000) begin
        fail("stream stopped aborted_before the reset point");
        break;
      end
    end
  endtask

  task automatic release_resets();
    repeat (3) @(posedge host_clk);
    host_rst_n = 1'b1;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    next_seq = '0;
    repeat (4) @(posedge clk);
    chan_xing_rst_n = 1'b1;
    @(posedge host_clk);
    host_xing_rst_n = 1'b1;
    host_chan_reset = 1'b0;
  endtask

  task automatic channel_reset();
    rst_n = 1'b0;
    chan_xing_rst_n = 1'b0;
    host_xing_rst_n = 1'b0;
    repeat (2) @(posedge host_clk);
    host_chan_reset = 1'b1;
    repeat (12) @(posedge clk);
    rst_n = 1'b1;
    next_seq = '0;
    queue_records(1);
    repeat (4) @(posedge clk);
    chan_xing_rst_n = 1'b1;
    repeat (2) @(posedge host_clk);
    host_xing_rst_n = 1'b1;
    @(posedge host_clk);
    host_chan_reset = 1'b0;
  endtask

  task automatic host_reset();
    host_rst_n = 1'b0;
    rst_n = 1'b0;
    chan_xing_rst_n = 1'b0;
    host_xing_rst_n = 1'b0;
    repeat (10) @(posedge host_clk);
    host_rst_n = 1'b1;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    next_seq = '0;
    queue_records(1);
    repeat (4) @(posedge clk);
    chan_xing_rst_n = 1'b1;
    @(posedge host_clk);
    host_xing_rst_n = 1'b1;
  endtask

  task automatic run_phase(input realtime chan, input realtime host, input int unsigned pct);
    int unsigned aborted_before;
    chan_half = chan;
    host_half = host;
    ready_pct = pct;
    $display("tb_fmt: phase with channel period %0.3f ns, host period %0.3f ns, ready %0d%%",
             2 * chan, 2 * host, pct);
    rst_n = 1'b0;
    chan_xing_rst_n = 1'b0;
    host_rst_n = 1'b0;
    host_xing_rst_n = 1'b0;
    host_chan_reset = 1'b1;
    next_seq = '0;
    release_resets();

    // Records of every kind, in order
    queue_records(6);
    wait_idle();
    $display("tb_fmt: %0d records sent and released", released);

    // Channel reset in mid-packet
    aborted_before = aborted_seen;
    src_q.push_back(make_record(0, 1'b1));
    next_seq++;
    src_q.push_back(make_record(1, 1'b1));
    next_seq++;
    src_q.push_back(make_record(2, 1'b1));
    next_seq++;
    wait_words(300);
    $display("tb_fmt: channel reset in mid-packet");
    channel_reset();
    queue_records(2);
    wait_idle();
    if (aborted_seen != aborted_before + 1) begin
      fail("channel reset did not complete the open packet");
    end

    // Host reset in mid-packet
    src_q.push_back(make_record(3, 1'b1));
    next_seq++;
    src_q.push_back(make_record(0, 1'b1));
    next_seq++;
    wait_words(500);
    $display("tb_fmt: host reset in mid-packet");
    host_reset();
    queue_records(2);
    wait_idle();
  endtask

  initial begin
    int unsigned cycles;
    cycles = 0;
    fork
      begin
        #1;
        run_phase(1.111, 4.0, 70);
        run_phase(2.5, 2.5, 90);
        run_phase(4.444, 1.111, 50);
        run_phase(1.111, 1.25, 100);
        $display("tb_fmt: %0d packets checked, %0d aborted", packets_seen, aborted_seen);
        $display("tb_fmt: %0d words in %0d host clocks inside packets at full ready", packet_words,
                 packet_clocks);
        if (packet_words * 100 < packet_clocks * 99) begin
          fail("stream below one word per host clock inside a packet");
        end
        if (errors == 0) begin
          $display("TEST PASSED");
        end else begin
          $display("tb_fmt: %0d errors", errors);
          $display("TEST FAILED");
        end
        $finish;
      end
      begin
        while (cycles < WATCHDOG) begin
          @(posedge clk);
          cycles++;
        end
        $display("tb_fmt: ERROR watchdog after %0d clocks", cycles);
        $display("TEST FAILED");
        $fatal(1);
      end
    join_any
  end

endmodule
