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

// Run the register script: W addr data, R addr value mask, P addr value mask limit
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
  fd = $fopen(path, "r");
  if (fd == 0) fail({"cannot open ", path});
  lines = 0;
  forever begin
    count = $fscanf(fd, "%s", op);
    if (count != 1) break;
    lines++;
    if (op == "W") begin
      if ($fscanf(fd, "%h %h", addr, value) != 2) fail("bad W line in the register script");
      apb_write(addr[APB_ADDR_W-1:0], value);
    end else if (op == "R") begin
      if ($fscanf(fd, "%h %h %h", addr, value, mask) != 3) fail("bad R line");
      apb_read(addr[APB_ADDR_W-1:0], data);
      if (((data ^ value) & mask) != 0) begin
        $display("%s: register %03h reads %08h, expected %08h under %08h", TB_NAME, addr, data,
                 value, mask);
        errors++;
      end
    end else if (op == "P") begin
      if ($fscanf(fd, "%h %h %h %d", addr, value, mask, limit) != 4) fail("bad P line");
      do begin
        apb_read(addr[APB_ADDR_W-1:0], data);
        limit--;
        if (limit < 0) fail($sformatf("register %03h never reached %08h", addr, value));
      end while (((data ^ value) & mask) != 0);
    end else begin
      fail({"unknown register script operation ", op});
    end
  end
  $fclose(fd);
  $display("%s: ran %0d register operations from %s", TB_NAME, lines, path);
endtask

`endif
