// RAM wrapper macro mapping testbench

module tb_ram_map;

  localparam int unsigned OPS = 6000;
  localparam int unsigned SP_CASES = 7;
  localparam int unsigned SP_WIDTH[SP_CASES] = '{32, 1536, 256, 256, 33, 8, 300};
  localparam int unsigned SP_DEPTH[SP_CASES] = '{512, 144, 1160, 128, 300, 100, 40};
  localparam int unsigned TP_CASES = 4;
  localparam int unsigned TP_WIDTH[TP_CASES] = '{64, 100, 46, 128};
  localparam int unsigned TP_DEPTH[TP_CASES] = '{300, 64, 32, 128};
  localparam int unsigned MAX_W = 1536;

  logic clk = 1'b0;
  always #1000 clk = ~clk;

  int unsigned errors = 0;
  int unsigned cycles = 0;
  bit          running = 1'b1;
  int unsigned reads_checked  [SP_CASES + TP_CASES];

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > OPS + 1000) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
  end

  function automatic logic [MAX_W-1:0] random_word();
    logic [MAX_W-1:0] word;
    for (int i = 0; i < MAX_W / 32; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  // Single-port cases against a plain array
  for (genvar g = 0; g < SP_CASES; g++) begin : g_sp
    localparam int unsigned W = SP_WIDTH[g];
    localparam int unsigned D = SP_DEPTH[g];
    localparam int unsigned A = $clog2(D);
    logic         en = 1'b0;
    logic         we = 1'b0;
    logic [A-1:0] addr = '0;
    logic [W-1:0] wdata = '0;
    logic [W-1:0] rdata;
    logic [W-1:0] model               [D];
    logic [W-1:0] expected;
    bit           expect_valid = 1'b0;
    bit           written             [D];

    dsg_ram_1rw #(
        .WIDTH(W),
        .DEPTH(D)
    ) u_ram (
        .clk  (clk),
        .rst_n(1'b1),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    // Check the word of the last read, which holds until the next read
    always @(negedge clk) begin
      if (expect_valid && rdata !== expected) begin
        errors++;
        $error("1rw %0dx%0d: read %h, expected %h", D, W, rdata, expected);
      end
    end

    always @(posedge clk) begin
      if (en && !we && written[addr]) begin
        expected <= model[addr];
        expect_valid <= 1'b1;
        reads_checked[g] <= reads_checked[g] + 1;
      end else if (en && !we) begin
        expect_valid <= 1'b0;
      end
      if (en && we) begin
        model[addr]   <= wdata;
        written[addr] <= 1'b1;
      end
      en    <= running && ($urandom_range(3) != 0);
      we    <= $urandom_range(1);
      addr  <= A'($urandom_range(D - 1));
      wdata <= W'(random_word());
    end
  end

  // Two-port cases, a read meeting a write returns the old word
  for (genvar g = 0; g < TP_CASES; g++) begin : g_tp
    localparam int unsigned W = TP_WIDTH[g];
    localparam int unsigned D = TP_DEPTH[g];
    localparam int unsigned A = $clog2(D);
    logic         re = 1'b0;
    logic         we = 1'b0;
    logic [A-1:0] raddr = '0;
    logic [A-1:0] waddr = '0;
    logic [W-1:0] wdata = '0;
    logic [W-1:0] rdata;
    logic [W-1:0] model               [D];
    logic [W-1:0] expected;
    bit           expect_valid = 1'b0;
    bit           written             [D];

    dsg_ram_1r1w #(
        .WIDTH(W),
        .DEPTH(D)
    ) u_ram (
        .clk  (clk),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata)
    );

    always @(negedge clk) begin
      if (expect_valid && rdata !== expected) begin
        errors++;
        $error("1r1w %0dx%0d: read %h, expected %h", D, W, rdata, expected);
      end
    end

    always @(posedge clk) begin
      if (re && written[raddr]) begin
        expected <= model[raddr];
        expect_valid <= 1'b1;
        reads_checked[SP_CASES+g] <= reads_checked[SP_CASES+g] + 1;
      end else if (re) begin
        expect_valid <= 1'b0;
      end
      if (we) begin
        model[waddr]   <= wdata;
        written[waddr] <= 1'b1;
      end
      re    <= running && ($urandom_range(2) != 0);
      we    <= running && ($urandom_range(1) != 0);
      raddr <= A'($urandom_range(D - 1));
      waddr <= ($urandom_range(3) == 0) ? raddr : A'($urandom_range(D - 1));
      wdata <= W'(random_word());
    end
  end

  task automatic check_kind(input string label, input int unsigned kind,
                            input int unsigned expect_kind);
    $display("%s: macro kind %0d", label, kind);
    if (kind != expect_kind) begin
      errors++;
      $error("%s: macro kind %0d, expected %0d", label, kind, expect_kind);
    end
  endtask

  initial begin
    $display("tb_ram_map: %0d single-port and %0d two-port shapes through the macro models",
             SP_CASES, TP_CASES);
    // Shapes chosen by the selection rule, worked out by hand from the macro list
    check_kind("1rw 512x32", g_sp[0].u_ram.g_macro.KIND, 4);
    check_kind("1rw 144x1536", g_sp[1].u_ram.g_macro.KIND, 0);
    check_kind("1rw 1160x256", g_sp[2].u_ram.g_macro.KIND, 0);
    check_kind("1rw 128x256", g_sp[3].u_ram.g_macro.KIND, 2);
    check_kind("1rw 300x33", g_sp[4].u_ram.g_macro.KIND, 5);
    check_kind("1rw 40x300", g_sp[6].u_ram.g_macro.KIND, 2);
    check_kind("1r1w 300x64", g_tp[0].u_ram.g_macro.KIND, 0);
    check_kind("1r1w 64x100", g_tp[1].u_ram.g_macro.KIND, 1);
    check_kind("1r1w 128x128", g_tp[3].u_ram.g_macro.KIND, 0);
    repeat (OPS) @(posedge clk);
    running = 1'b0;
    repeat (4) @(posedge clk);
    for (int i = 0; i < SP_CASES + TP_CASES; i++) begin
      $display("shape %0d: %0d reads checked", i, reads_checked[i]);
      if (reads_checked[i] < 100) begin
        errors++;
        $error("shape %0d: too few reads checked", i);
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_ram_map failed");
    end
    $finish;
  end

endmodule
