// Read stream sink and record checker

// Counters and queues are updated in place inside the clocked processes, which is
// intended in this testbench model.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
// The handshake properties are disabled by the same reset that clears the checker.
/* verilator lint_off SYNCASYNCNET */

module dsg_axis_sink #(
    parameter int unsigned READY_PCT    = 70,
    parameter int unsigned SEED         = 1,
    parameter int unsigned DATA_W       = 32,
    parameter int unsigned RECORD_WORDS = 1023
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     tvalid,
    output logic                     tready,
    input  logic        [DATA_W-1:0] tdata,
    input  logic                     tlast,
    input  logic                     stall,
    output int unsigned              records_checked,
    output int unsigned              errors,
    output logic                     all_seen
);

  // Header lengths in the expectation file
  localparam int LENGTH_ANY = -1;

  // Status word bits
  localparam int unsigned STATUS_HAS_DATA = 24;
  localparam int unsigned STATUS_CRC_OK = 25;
  localparam int unsigned STATUS_CONVERGED = 26;
  localparam int unsigned STATUS_ABORTED = 30;
  localparam int unsigned STATUS_ERROR = 31;

  typedef struct {
    int          words;
    int          check_data;
    logic [31:0] status;
    logic [31:0] mask;
    int unsigned first;
  } record_t;

  record_t                  expected        [$];
  logic        [DATA_W-1:0] expected_words  [$];
  logic        [DATA_W-1:0] packet          [$];
  logic        [      31:0] rand_state;
  int unsigned              next_record = 0;
  int unsigned              error_count = 0;
  bit                       loaded = 1'b0;

  // Read an expectation file and restart the comparison at its first record
  task automatic load(input string path);
    int             fd;
    int             count;
    string          tag;
    record_t        rec;
    logic    [31:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("dsg_axis_sink: ERROR cannot open %s", path);
      error_count++;
      return;
    end
    expected.delete();
    expected_words.delete();
    next_record = 0;
    forever begin
      count = $fscanf(fd, "%s %d %d %h %h", tag, rec.words, rec.check_data, rec.status, rec.mask);
      if (count != 5) break;
      if (tag != "R") begin
        $display("dsg_axis_sink: ERROR bad record tag %s in %s", tag, path);
        error_count++;
        break;
      end
      rec.first = expected_words.size();
      if (rec.check_data != 0) begin
        for (int i = 0; i < rec.words; i++) begin
          if ($fscanf(fd, "%h", word) != 1) begin
            $display("dsg_axis_sink: ERROR short record %0d in %s", expected.size(), path);
            error_count++;
            break;
          end
          expected_words.push_back(word);
        end
      end
      expected.push_back(rec);
    end
    $fclose(fd);
    loaded = 1'b1;
    $display("dsg_axis_sink: %0d expected records from %s", expected.size(), path);
  endtask

  // Restart the ready pattern from another seed
  task automatic reseed(input int unsigned value);
    rand_state = (value == 0) ? 32'h1 : value;
  endtask

  initial rand_state = (SEED == 0) ? 32'h1 : SEED;

  function automatic logic [31:0] xorshift(input logic [31:0] x);
    logic [31:0] y;
    y = x ^ (x << 13);
    y = y ^ (y >> 17);
    y = y ^ (y << 5);
    return y;
  endfunction

  // Draw the ready pattern
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
    end else begin
      rand_state <= xorshift(rand_state);
      tready     <= !stall && ((rand_state % 100) < READY_PCT);
    end
  end

  // Compare one finished packet with the next expected record
  task automatic check_packet();
    record_t        rec;
    int             data_words;
    logic    [31:0] status;
    int             bad;
    data_words = packet.size() - 1;
    status     = packet[packet.size()-1];
    if (data_words != 0 && data_words != RECORD_WORDS) begin
      $display("dsg_axis_sink: ERROR record %0d has %0d words before its status word", next_record,
               data_words);
      error_count++;
    end
    // Check has_data against the length; a packet completed after a channel reset has
    // 1,023 filler words and has_data 0.
    if (status[STATUS_ABORTED]) begin
      if (data_words != RECORD_WORDS || status[STATUS_HAS_DATA]) begin
        $display("dsg_axis_sink: ERROR aborted record %0d has %0d data words and has_data %0b",
                 next_record, data_words, status[STATUS_HAS_DATA]);
        error_count++;
      end
    end else if (status[STATUS_HAS_DATA] != (data_words != 0)) begin
      $display("dsg_axis_sink: ERROR record %0d has_data %0b with %0d data words", next_record,
               status[STATUS_HAS_DATA], data_words);
      error_count++;
    end
    if (status[STATUS_ERROR] !=
        !(status[STATUS_HAS_DATA] && status[STATUS_CRC_OK] && status[STATUS_CONVERGED])) begin
      $display("dsg_axis_sink: ERROR record %0d error bit %0b with status %08h", next_record,
               status[31], status);
      error_count++;
    end
    if (next_record >= expected.size()) begin
      $display("dsg_axis_sink: ERROR unexpected record %0d, status %08h", next_record, status);
      error_count++;
      next_record++;
      return;
    end
    rec = expected[next_record];
    if (rec.words != LENGTH_ANY && rec.words != data_words) begin
      $display("dsg_axis_sink: ERROR record %0d has %0d data words, expected %0d", next_record,
               data_words, rec.words);
      error_count++;
    end
    if (((status ^ rec.status) & rec.mask) != 0) begin
      $display("dsg_axis_sink: ERROR record %0d status %08h, expected %08h under mask %08h",
               next_record, status, rec.status, rec.mask);
      error_count++;
    end
    if (rec.check_data != 0 && data_words == rec.words) begin
      bad = 0;
      for (int i = 0; i < data_words; i++) begin
        if (packet[i] !== expected_words[rec.first+i]) begin
          if (bad < 4) begin
            $display("dsg_axis_sink: ERROR record %0d word %0d is %08h, expected %08h",
                     next_record, i, packet[i], expected_words[rec.first+i]);
          end
          bad++;
        end
      end
      if (bad != 0) begin
        $display("dsg_axis_sink: ERROR record %0d has %0d wrong data words", next_record, bad);
        error_count++;
      end
    end
    $display("dsg_axis_sink: record %0d, %0d data words, status %08h", next_record, data_words,
             status);
    next_record++;
  endtask

  // Check that the port is closed in reset
  // Sample on the clock only, because TVALID falls in the same instant as the reset edge. Skip
  // the first clock of the run, in which a random start behind a reset net that starts low is
  // still being cleared.
  bit clocked = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && clocked && tvalid) begin
      $display("dsg_axis_sink: ERROR TVALID high in reset");
      error_count++;
    end
    clocked = 1'b1;
  end

  // Collect beats into packets
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet.delete();
    end else if (tvalid && tready) begin
      packet.push_back(tdata);
      if (tlast) begin
        check_packet();
        packet.delete();
      end else if (packet.size() > RECORD_WORDS + 1) begin
        $display("dsg_axis_sink: ERROR record %0d runs past %0d words with no TLAST", next_record,
                 RECORD_WORDS + 1);
        error_count++;
        packet.delete();
      end
    end
  end

  assign all_seen        = loaded && (next_record >= expected.size());
  assign records_checked = next_record;
  assign errors          = error_count;

`ifndef SYNTHESIS
  // Remember a reset pulse until the next clock
  // A pulse shorter than a clock falls between two edges, and a simulator that
  // tests disable iff only at the clock would miss it, so the handshake checks
  // also stand down on this flag.
  logic reset_pulse = 1'b0;

  always @(negedge rst_n) begin
    reset_pulse = 1'b1;
  end

  always @(posedge clk) begin
    reset_pulse <= 1'b0;
  end

  // Check the stream handshake
  property hold_valid;
    @(posedge clk) disable iff (!rst_n || reset_pulse) tvalid && !tready |=> tvalid;
  endproperty

  property hold_payload;
    @(posedge clk) disable iff (!rst_n || reset_pulse) tvalid && !tready |=> $stable(
        tdata
    ) && $stable(
        tlast
    );
  endproperty

  assert property (hold_valid)
  else begin
    $display("dsg_axis_sink: ERROR TVALID dropped before TREADY");
    error_count++;
  end

  assert property (hold_payload)
  else begin
    $display("dsg_axis_sink: ERROR TDATA or TLAST changed while stalled");
    error_count++;
  end
`endif

endmodule

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
