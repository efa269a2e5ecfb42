// Shared testbench clocks, failure and APB tasks

// A testbench that includes this file declares clk and host_clk with their
// half periods clk_half_ps and host_half_ps, the APB signals, an errors
// counter and the string parameter TB_NAME. A channel-only testbench defines
// DSG_TB_CHANNEL_ONLY first and gets the channel clock and fail alone.

`ifndef DSG_TB_APB_TIMEOUT
`define DSG_TB_APB_TIMEOUT 20000
`endif

// Fail with a message
task automatic fail(input string why);
  $display("TEST FAILED: %s", why);
  $fatal(1, "%s", why);
endtask

`ifdef DSG_TB_CHANNEL_ONLY

// Channel clock at 450 MHz
initial clk = 1'b0;
always #1111 clk = ~clk;

`else

// Take the half periods from plusargs so that a run can pick any ratio
initial begin
  clk = 1'b0;
  host_clk = 1'b0;
  if (!$value$plusargs("clk_half_ps=%d", clk_half_ps)) clk_half_ps = 1111;
  if (!$value$plusargs("host_half_ps=%d", host_half_ps)) host_half_ps = 2777;
  if (clk_half_ps <= 0 || host_half_ps <= 0) fail("clock half periods must be positive");
end

// The half periods are run-time values, checked positive above
/* verilator lint_off ZERODLY */
always #(clk_half_ps) clk = ~clk;
always #(host_half_ps) host_clk = ~host_clk;
/* verilator lint_on ZERODLY */

// APB write, waiting out PREADY
task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
  int waited;
  @(posedge host_clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b1;
  paddr <= addr;
  pwdata <= data;
  pstrb <= 4'hF;
  @(posedge host_clk);
  penable <= 1'b1;
  waited = 0;
  do begin
    @(posedge host_clk);
    waited++;
    if (waited > `DSG_TB_APB_TIMEOUT) fail($sformatf("APB write to %03h never completed", addr));
  end while (!pready);
  if (pslverr) fail($sformatf("APB write to %03h answered with PSLVERR", addr));
  psel <= 1'b0;
  penable <= 1'b0;
  pwrite <= 1'b0;
endtask

// APB read, waiting out PREADY. With now set the setup phase is driven at once, to meet the
// next host clock edge.
task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                        input bit now = 1'b0);
  int waited;
  if (!now) @(posedge host_clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b0;
  paddr <= addr;
  @(posedge host_clk);
  penable <= 1'b1;
  waited = 0;
  do begin
    @(posedge host_clk);
    waited++;
    if (waited > `DSG_TB_APB_TIMEOUT) fail($sformatf("APB read of %03h never completed", addr));
  end while (!pready);
  if (pslverr) fail($sformatf("APB read of %03h answered with PSLVERR", addr));
  data = prdata;
  psel <= 1'b0;
  penable <= 1'b0;
endtask

// Zone entries as the register scripts wrote them. Words 16 to 23 start unknown, because the
// table is not reset.
localparam int HOST_ZONES = 32;
localparam int HOST_ZONE_WORDS = 24;
logic [31:0] zone_entry[HOST_ZONES][HOST_ZONE_WORDS];
bit zone_entry_known[HOST_ZONES][HOST_ZONE_WORDS];
int selected_zone = -1;
logic [31:0] selected_entry[HOST_ZONE_WORDS];
bit reader_words_cleared = 1'b0;

// Keep the shadow of one register write
function automatic void note_write(input logic [31:0] addr, input logic [31:0] data);
  int zone;
  int word;
  if (addr >= 32'h800 && addr < 32'h1000) begin
    zone = int'((addr - 32'h800) >> 6);
    word = int'(addr[5:2]);
  end else if (addr >= 32'h400 && addr < 32'h800) begin
    zone = int'((addr - 32'h400) >> 5);
    word = 16 + int'(addr[4:2]);
    // A one-reader build ignores the two-reader words
    if (DSG_BUILD.readers < 2) data = '0;
  end else begin
    // Keep the entry that a ZONE_SEL write commits
    if (addr == 32'h00C) begin
      selected_zone  = int'(data[4:0]);
      selected_entry = zone_entry[selected_zone];
    end
    return;
  end
  zone_entry[zone][word] = data;
  zone_entry_known[zone][word] = 1'b1;
endfunction

// Address of two-reader word w (16 to 23) of a zone entry
function automatic logic [31:0] reader_word_addr(input int zone, input int word);
  return 32'h400 + 32'(32 * zone) + 32'(4 * (word - 16));
endfunction

// Write 0 to every two-reader word of every entry, once a simulation
task automatic clear_reader_words();
  if (DSG_BUILD.readers > 1) begin
    for (int zone = 0; zone < HOST_ZONES; zone++) begin
      for (int word = 16; word < HOST_ZONE_WORDS; word++) begin
        apb_write(reader_word_addr(zone, word) [APB_ADDR_W-1:0], '0);
        note_write(reader_word_addr(zone, word), '0);
      end
    end
    $display("%s: two-reader words of every zone entry cleared", TB_NAME);
  end else begin
    for (int zone = 0; zone < HOST_ZONES; zone++) begin
      for (int word = 16; word < HOST_ZONE_WORDS; word++)
      note_write(reader_word_addr(zone, word), '0);
    end
  end
  reader_words_cleared = 1'b1;
endtask

// Give an entry that a script wrote with 16 words the two-reader words 0
task automatic default_reader_words(input int zone);
  bit stale;
  stale = 1'b0;
  for (int word = 16; word < HOST_ZONE_WORDS; word++) begin
    if (!zone_entry_known[zone][word] || zone_entry[zone][word] != 0) stale = 1'b1;
  end
  if (!stale) return;
  for (int word = 16; word < HOST_ZONE_WORDS; word++) begin
    apb_write(reader_word_addr(zone, word) [APB_ADDR_W-1:0], '0);
    note_write(reader_word_addr(zone, word), '0);
  end
  $display("%s: two-reader words of zone %0d written 0 after its 16 words", TB_NAME, zone);
endtask

// Run the register script: W addr data, R addr value mask, P addr value mask limit. An entry
// whose 16 words the script writes without its two-reader words gets those written 0.
task automatic run_apb_script(input string path);
  int fd;
  int count;
  string op;
  logic [31:0] addr;
  logic [31:0] value;
  logic [31:0] mask;
  logic [31:0] data;
  int limit;
  int lines;
  string ops[$];
  logic [31:0] addrs[$];
  logic [31:0] values[$];
  logic [31:0] masks[$];
  int limits[$];
  bit gives[HOST_ZONES];
  if (!reader_words_cleared) clear_reader_words();

  // Read the whole script first, to see which entries get their two-reader words
  fd = $fopen(path, "r");
  if (fd == 0) fail({"cannot open ", path});
  foreach (gives[z]) gives[z] = 1'b0;
  forever begin
    count = $fscanf(fd, "%s", op);
    if (count != 1) break;
    mask  = '0;
    limit = 0;
    if (op == "W") begin
      if ($fscanf(fd, "%h %h", addr, value) != 2) fail("bad W line in the register script");
      if (addr >= 32'h400 && addr < 32'h800) gives[int'((addr-32'h400)>>5)] = 1'b1;
    end else if (op == "R") begin
      if ($fscanf(fd, "%h %h %h", addr, value, mask) != 3) fail("bad R line");
    end else if (op == "P") begin
      if ($fscanf(fd, "%h %h %h %d", addr, value, mask, limit) != 4) fail("bad P line");
    end else begin
      fail({"unknown register script operation ", op});
    end
    ops.push_back(op);
    addrs.push_back(addr);
    values.push_back(value);
    masks.push_back(mask);
    limits.push_back(limit);
  end
  $fclose(fd);

  lines = 0;
  foreach (ops[i]) begin
    lines++;
    addr  = addrs[i];
    value = values[i];
    mask  = masks[i];
    limit = limits[i];
    if (ops[i] == "W") begin
      apb_write(addr[APB_ADDR_W-1:0], value);
      note_write(addr, value);
      if (addr >= 32'h800 && addr < 32'h1000 && addr[5:2] == 4'd15 &&
          !gives[int'((addr-32'h800)>>6)])
        default_reader_words(int'((addr - 32'h800) >> 6));
    end else if (ops[i] == "R") begin
      apb_read(addr[APB_ADDR_W-1:0], data);
      if (((data ^ value) & mask) != 0) begin
        $display("%s: register %03h reads %08h, expected %08h under %08h", TB_NAME, addr, data,
                 value, mask);
        errors++;
      end
    end else begin
      do begin
        apb_read(addr[APB_ADDR_W-1:0], data);
        limit--;
        if (limit < 0) fail($sformatf("register %03h never reached %08h", addr, value));
      end while (((data ^ value) & mask) != 0);
    end
  end
  $display("%s: ran %0d register operations from %s", TB_NAME, lines, path);
endtask

`endif
