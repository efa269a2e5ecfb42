// Write stream source

// Counters and queues are updated in place inside the clocked processes, which is
// intended in this testbench model.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
// The reset checks sample the reset on the clock.
/* verilator lint_off SYNCASYNCNET */

module dsg_axis_source #(
    parameter int unsigned VALID_PCT = 80,
    parameter int unsigned SEED      = 1,
    parameter int unsigned DATA_W    = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     tvalid,
    input  logic                     tready,
    output logic        [DATA_W-1:0] tdata,
    output logic                     tlast,
    input  logic                     enable,
    input  logic                     hold,
    output int unsigned              sectors_sent,
    output int unsigned              sectors_dropped,
    output logic                     in_sector,
    output logic                     all_sent,
    output int unsigned              errors
);

  // TLAST placement codes in the sector file
  localparam int TLAST_ON_LAST = -1;
  localparam int TLAST_NONE = -2;

  typedef struct {
    int          words;
    int          tlast_at;
    int          stall_at;
    int          stall_len;
    int unsigned first;
  } sector_t;

  sector_t                  sectors             [$];
  logic        [DATA_W-1:0] words               [$];
  logic        [      31:0] rand_state;
  int unsigned              sector_index = 0;
  int unsigned              word_index = 0;
  int unsigned              stall_left = 0;
  int unsigned              sent_count = 0;
  int unsigned              dropped_count = 0;
  int unsigned              error_count = 0;
  bit                       stalled_here = 1'b0;
  bit                       loaded = 1'b0;

  // Read a sector file
  task automatic load(input string path);
    int             fd;
    int             count;
    string          tag;
    sector_t        sec;
    logic    [31:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("dsg_axis_source: ERROR cannot open %s", path);
      error_count++;
      return;
    end
    sectors.delete();
    words.delete();
    forever begin
      count =
          $fscanf(fd, "%s %d %d %d %d", tag, sec.words, sec.tlast_at, sec.stall_at, sec.stall_len);
      if (count != 5) break;
      if (tag != "S" || sec.words < 1) begin
        $display("dsg_axis_source: ERROR bad sector header %s %0d in %s", tag, sec.words, path);
        error_count++;
        break;
      end
      sec.first = words.size();
      for (int i = 0; i < sec.words; i++) begin
        if ($fscanf(fd, "%h", word) != 1) begin
          $display("dsg_axis_source: ERROR short sector %0d in %s", sectors.size(), path);
          error_count++;
          break;
        end
        words.push_back(word);
      end
      sectors.push_back(sec);
    end
    $fclose(fd);
    loaded = 1'b1;
    $display("dsg_axis_source: %0d sectors from %s", sectors.size(), path);
  endtask

  // Restart the valid pattern from another seed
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

  function automatic logic last_flag(input sector_t sec, input int unsigned index);
    if (sec.tlast_at == TLAST_ON_LAST) return index == sec.words - 1;
    if (sec.tlast_at == TLAST_NONE) return 1'b0;
    return index == sec.tlast_at;
  endfunction

  // Step through the sectors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      tlast  <= 1'b0;
      if (word_index != 0) begin
        $display("dsg_axis_source: sector %0d dropped by reset after %0d words", sector_index,
                 word_index);
        dropped_count++;
        sector_index++;
      end
      word_index   = 0;
      stall_left   = 0;
      stalled_here = 1'b0;
    end else begin : step
      bit      present;
      sector_t sec;

      // Retire the accepted word
      if (tvalid && tready) begin
        word_index++;
        if (word_index == sectors[sector_index].words) begin
          sent_count++;
          sector_index++;
          word_index   = 0;
          stalled_here = 1'b0;
        end
      end

      // Start a requested stall once per sector
      present = 1'b0;
      if (sector_index < sectors.size()) begin
        sec = sectors[sector_index];
        if (!stalled_here && sec.stall_at >= 0 && word_index == sec.stall_at &&
            !(tvalid && !tready)) begin
          stall_left   = sec.stall_len;
          stalled_here = 1'b1;
        end
      end

      // Hold an offered word until it is taken
      rand_state <= xorshift(rand_state);
      if (tvalid && !tready) begin
        present = 1'b1;
      end else if (sector_index < sectors.size()) begin
        if (stall_left != 0) begin
          stall_left--;
        end else begin
          present = !hold && (word_index != 0 || enable) && ((rand_state % 100) < VALID_PCT);
        end
      end
      tvalid <= present;
      if (present) begin
        tdata <= words[sec.first+word_index];
        tlast <= last_flag(sec, word_index);
      end
    end
  end

  assign sectors_sent    = sent_count;
  assign sectors_dropped = dropped_count;
  assign in_sector       = word_index != 0;
  assign all_sent        = loaded && (sector_index >= sectors.size());
  assign errors          = error_count;

`ifndef SYNTHESIS
  // Check that the port is closed in reset
  // Sample on the clock only, because TREADY falls in the same instant as the reset edge. Skip
  // the first clock of the run, in which a random start behind a reset net that starts low is
  // still being cleared.
  bit clocked = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && clocked && tready) begin
      $display("dsg_axis_source: ERROR TREADY high in reset");
      error_count++;
    end
    clocked = 1'b1;
  end
`endif

endmodule

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
