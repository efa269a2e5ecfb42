// Stream component loopback

module tb_axis_loop;

  localparam int unsigned PACKETS = 8;
  localparam int unsigned PLANTED_ERRORS = 1;
  localparam int unsigned WATCHDOG = 40000;

  logic               clk;
  logic               rst_n;
  logic               tvalid;
  logic               tready;
  logic        [31:0] tdata;
  logic               tlast;
  logic               hold;
  int unsigned        records_checked;
  int unsigned        sink_errors;
  int unsigned        source_errors;
  int unsigned        sectors_sent;
  int unsigned        sectors_dropped;
  logic               all_seen;
  logic               in_sector;
  logic               all_sent;
  string              vec;

  dsg_axis_source #(
      .VALID_PCT(60),
      .SEED     (5)
  ) u_source (
      .clk            (clk),
      .rst_n          (rst_n),
      .tvalid         (tvalid),
      .tready         (tready),
      .tdata          (tdata),
      .tlast          (tlast),
      .enable         (1'b1),
      .hold           (hold),
      .sectors_sent   (sectors_sent),
      .sectors_dropped(sectors_dropped),
      .in_sector      (in_sector),
      .all_sent       (all_sent),
      .errors         (source_errors)
  );

  dsg_axis_sink #(
      .READY_PCT(50),
      .SEED     (9)
  ) u_sink (
      .clk            (clk),
      .rst_n          (rst_n),
      .tvalid         (tvalid),
      .tready         (tready),
      .tdata          (tdata),
      .tlast          (tlast),
      .stall          (1'b0),
      .records_checked(records_checked),
      .errors         (sink_errors),
      .all_seen       (all_seen)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Hold the source now and then
  always @(posedge clk) hold <= ($urandom % 16) == 0;

  initial begin
    int unsigned cycles;
    rst_n = 1'b0;
    hold  = 1'b0;
    if (!$value$plusargs("vec=%s", vec)) begin
      $display("tb_axis_loop: no +vec=<dir> given");
      $display("TEST FAILED");
      $fatal(1);
    end

    // Load both files
    u_source.load({vec, "/packets.txt"});
    u_sink.load({vec, "/records.txt"});
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_axis_loop: out of reset, %0d packets to loop", PACKETS);

    // Run until every record is seen or the watchdog fires
    cycles = 0;
    while (!all_seen && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    repeat (10) @(posedge clk);
    $display("tb_axis_loop: %0d records checked in %0d clocks, sink errors %0d, source errors %0d",
             records_checked, cycles, sink_errors, source_errors);

    if (cycles >= WATCHDOG) $display("tb_axis_loop: watchdog expired");
    if (cycles < WATCHDOG && records_checked == PACKETS && sectors_sent == PACKETS &&
        sink_errors == PLANTED_ERRORS && source_errors == 0 && sectors_dropped == 0 && all_sent &&
        !in_sector) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("tb_axis_loop: expected %0d records and exactly %0d planted error", PACKETS,
             PLANTED_ERRORS);
    end
    $finish;
  end

endmodule
