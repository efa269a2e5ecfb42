// Secondary reader delay line

module dsg_rd_delay
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  dsg_set_t                            set,
    input  logic                                valid,
    input  logic     [CFG.lanes-1:0][SMP_W-1:0] sample_in,
    input  logic     [CFG.lanes-1:0]            erasure_in,
    output logic     [CFG.lanes-1:0][SMP_W-1:0] sample_out,
    output logic     [CFG.lanes-1:0]            erasure_out
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned DELAY_MAX = 2 ** RD_DELAY_W - 1;
  localparam int unsigned HISTORY = DELAY_MAX / LANES + 1;
  localparam int unsigned ITEM_W = SMP_W + 1;
  localparam int unsigned WHOLE_W = RD_DELAY_W - LANE_W;

  typedef logic [LANES-1:0][ITEM_W-1:0] word_t;

  // Pair each sample with its erasure flag
  word_t word_in;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      word_in[lane] = {erasure_in[lane], sample_in[lane]};
    end
  end

  // Shift whole clocks on valid
  word_t [HISTORY-1:0] history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (valid) begin
      history[0] <= word_in;
      for (int age = 1; age < HISTORY; age++) begin
        history[age] <= history[age-1];
      end
    end
  end

  // Words by age in clocks, the input being age 0
  word_t [HISTORY:0] words;

  always_comb begin
    words[0] = word_in;
    for (int age = 1; age <= HISTORY; age++) begin
      words[age] = history[age-1];
    end
  end

  // Split the delay into whole clocks and a lane rotation
  logic [WHOLE_W-1:0] whole;
  logic [ LANE_W-1:0] rotate;

  assign whole  = set.zone.rd_delay[RD_DELAY_W-1:LANE_W];
  assign rotate = set.zone.rd_delay[LANE_W-1:0];

  // Rotate lanes across the two words of ages whole and whole + 1
  word_t newer;
  word_t older;
  word_t word_out;

  always_comb begin
    newer = words[whole];
    older = words[int'(whole)+1];
    for (int lane = 0; lane < LANES; lane++) begin
      logic [LANE_W-1:0] source;
      source = LANE_W'(lane) - rotate;
      if (LANE_W'(lane) >= rotate) begin
        word_out[lane] = newer[source];
      end else begin
        word_out[lane] = older[source];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      {erasure_out[lane], sample_out[lane]} = word_out[lane];
    end
  end

`ifndef SYNTHESIS
  // Stream of the last clocks, the newest sample last
  logic [(HISTORY+1)*LANES-1:0][ITEM_W-1:0] stream;

  always_comb begin
    for (int age = 0; age <= HISTORY; age++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        stream[(HISTORY-age)*LANES+lane] = words[age][lane];
      end
    end
  end

  // Every lane carries the sample exactly D bits older than its input lane
  generate
    for (genvar lane = 0; lane < LANES; lane++) begin : g_check
      delay_line_order :
      assert property (@(posedge clk) disable iff (!rst_n)
        word_out[lane] == stream[HISTORY*LANES+lane-int'(set.zone.rd_delay)]);
    end
  endgenerate

  delay_line_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !valid |=> $stable(history));

  delay_line_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    (set.zone.rd_delay == '0) |-> (sample_out == sample_in) && (erasure_out == erasure_in));
`endif

endmodule
