// Servo vectoring CORDIC

module dsg_srv_cordic
  import dsg_srv_pkg::*;
  import dsg_srv_table_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic signed  [  SRV_SUM_W-1:0] in_i,
    input  logic signed  [  SRV_SUM_W-1:0] in_q,
    input  dsg_srv_tag_e                   in_tag,
    output logic                           out_valid,
    output logic         [  SRV_MAG_W-1:0] mag,
    output logic         [SRV_ANGLE_W-1:0] angle,
    output dsg_srv_tag_e                   out_tag
);

  localparam int unsigned ITERS = SRV_CORDIC_ITERS;
  localparam int unsigned ROUND_SHIFT = SRV_Z_W - SRV_ANGLE_W;
  localparam logic [SRV_Z_W-1:0] QUARTER_TURN = SRV_Z_W'(1) << (SRV_Z_W - 2);
  localparam logic [SRV_Z_W-1:0] ANGLE_HALF = SRV_Z_W'(1) << (ROUND_SHIFT - 1);

  typedef logic signed [SRV_CORDIC_W-1:0] coord_t;
  typedef logic [SRV_Z_W-1:0] turn_t;

  localparam int unsigned LOW_W = SRV_CORDIC_W / 2;
  localparam int unsigned HIGH_W = SRV_CORDIC_W - LOW_W;

  // One stage of the pipeline
  typedef struct packed {
    logic         valid;
    dsg_srv_tag_e tag;
    coord_t       x;
    coord_t       y;
    turn_t        z;
  } stage_t;

  // Add or subtract with a carry-select upper half. The direction bit reaches
  // every bit of both coordinates, so the add must not also ripple through
  // all 28 bits to close at 450 MHz.
  function automatic coord_t add_sub(input coord_t base, input coord_t term, input logic sub);
    coord_t              operand;
    logic   [   LOW_W:0] low;
    logic   [HIGH_W-1:0] high_carry;
    logic   [HIGH_W-1:0] high_plain;
    operand = sub ? ~term : term;
    low = {1'b0, base[LOW_W-1:0]} + {1'b0, operand[LOW_W-1:0]} + (LOW_W + 1)'(sub);
    high_plain = base[SRV_CORDIC_W-1:LOW_W] + operand[SRV_CORDIC_W-1:LOW_W];
    high_carry = base[SRV_CORDIC_W-1:LOW_W] + operand[SRV_CORDIC_W-1:LOW_W] + HIGH_W'(1);
    return {low[LOW_W] ? high_carry : high_plain, low[LOW_W-1:0]};
  endfunction

  // Pre-rotate into the right half plane
  stage_t [ITERS:0] stage;
  coord_t wide_i;
  coord_t wide_q;

  assign wide_i = coord_t'(in_i);
  assign wide_q = coord_t'(in_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage[0] <= '0;
    end else begin
      stage[0].valid <= in_valid;
      stage[0].tag   <= in_tag;
      if (!in_i[SRV_SUM_W-1]) begin
        stage[0].x <= wide_i;
        stage[0].y <= wide_q;
        stage[0].z <= '0;
      end else if (!in_q[SRV_SUM_W-1]) begin
        stage[0].x <= wide_q;
        stage[0].y <= -wide_i;
        stage[0].z <= QUARTER_TURN;
      end else begin
        stage[0].x <= -wide_q;
        stage[0].y <= wide_i;
        stage[0].z <= -QUARTER_TURN;
      end
    end
  end

  // Rotate towards the x axis, one iteration a stage
  for (genvar iter = 0; iter < ITERS; iter++) begin : g_iter
    localparam turn_t ATAN = turn_t'(SRV_ATAN[iter]);
    logic   down;
    coord_t x_next;
    coord_t y_next;
    turn_t  z_next;

    assign down   = stage[iter].y[SRV_CORDIC_W-1];
    assign x_next = add_sub(stage[iter].x, stage[iter].y >>> iter, down);
    assign y_next = add_sub(stage[iter].y, stage[iter].x >>> iter, !down);
    assign z_next = down ? stage[iter].z - ATAN : stage[iter].z + ATAN;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage[iter+1] <= '0;
      end else begin
        stage[iter+1].valid <= stage[iter].valid;
        stage[iter+1].tag   <= stage[iter].tag;
        stage[iter+1].x     <= x_next;
        stage[iter+1].y     <= y_next;
        stage[iter+1].z     <= z_next;
      end
    end
  end

  // Round the angle and take the magnitude
  logic [SRV_ANGLE_W-1:0] rounded;

  assign rounded = SRV_ANGLE_W'((stage[ITERS].z + ANGLE_HALF) >> ROUND_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_tag   <= SRV_TAG_PRE;
      mag       <= '0;
      angle     <= '0;
    end else begin
      out_valid <= stage[ITERS].valid;
      out_tag   <= stage[ITERS].tag;
      mag       <= stage[ITERS].x[SRV_MAG_W-1:0];
      angle     <= rounded;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  for (genvar iter = 0; iter < ITERS; iter++) begin : g_check
    logic signed [SRV_CORDIC_W:0] x_wide;
    logic signed [SRV_CORDIC_W:0] y_wide;

    assign y_wide = (SRV_CORDIC_W + 1)'(stage[iter].y) >>> iter;
    assign x_wide = (SRV_CORDIC_W + 1)'(stage[iter].x) +
        (stage[iter].y[SRV_CORDIC_W-1] ? -y_wide : y_wide);

    assert_x_grows :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage[iter].valid |-> (g_iter[iter].x_next >= stage[iter].x));

    assert_x_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage[iter].valid |-> (x_wide[SRV_CORDIC_W] == x_wide[SRV_CORDIC_W-1]));
  end

  assert_x_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage[0].valid |-> !stage[0].x[SRV_CORDIC_W-1]);
`endif

endmodule
