// Servo NCO and delay line

module dsg_srv_nco
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        start,
    input  logic        [SRV_STEP_W-1:0]                step,
    input  logic        [ CFG.lanes-1:0][    SMP_W-1:0] sample,
    input  logic                                        gate,
    output logic        [ CFG.lanes-1:0][    SMP_W-1:0] pre_sample,
    output logic        [ CFG.lanes-1:0][SRV_POS_W-1:0] pre_pos,
    output logic                                        pre_gate,
    input  logic signed [SRV_FRAC_W+1:0]                beta,
    output logic        [ CFG.lanes-1:0][    SMP_W-1:0] dly_sample,
    output logic        [ CFG.lanes-1:0][SRV_POS_W-1:0] dly_pos,
    output logic                                        dly_gate
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned LANE_LOG2 = $clog2(LANES);

  typedef logic [SRV_POS_W-1:0] pos_t;
  typedef logic [LANES-1:0][SMP_W-1:0] lanes_t;

  // One clock of the delay line
  typedef struct packed {
    lanes_t sample;
    pos_t acc;
    logic gate;
  } slot_t;

  // Step and lane constants, fixed for the wedge
  logic [SRV_STEP_W-1:0] step_q;
  pos_t [LANES-1:0] lane_step;
  pos_t clock_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q    <= '0;
      lane_step <= '0;
    end else if (start) begin
      step_q <= step;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_step[lane] <= pos_t'(step) * pos_t'(lane);
      end
    end
  end

  assign clock_step = pos_t'(step_q) << LANE_LOG2;

  // Accumulate lane 0's position
  pos_t acc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= '0;
    end else if (start) begin
      acc <= '0;
    end else begin
      acc <= acc + clock_step;
    end
  end

  // Register the port samples and the gate
  lanes_t in_sample;
  logic   in_gate;
  slot_t  in_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sample <= '0;
      in_gate   <= 1'b0;
    end else begin
      in_sample <= sample;
      in_gate   <= gate;
    end
  end

  assign in_slot = '{sample : in_sample, acc: acc, gate: in_gate};

  // Form the undelayed lane positions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_sample <= '0;
      pre_pos    <= '0;
      pre_gate   <= 1'b0;
    end else begin
      pre_sample <= in_sample;
      pre_gate   <= in_gate;
      for (int lane = 0; lane < LANES; lane++) begin
        pre_pos[lane] <= acc + lane_step[lane];
      end
    end
  end

  // Delay the samples, lane 0's position and the gate
  slot_t [SRV_DELAY-1:0] line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line <= '0;
    end else begin
      line <= {line[SRV_DELAY-2:0], in_slot};
    end
  end

  // Offset the lanes by the preamble phase
  pos_t [LANES-1:0] lane_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_offset <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_offset[lane] <= lane_step[lane] - pos_t'(SRV_POS_W'(beta));
      end
    end
  end

  // Correct the delayed positions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_sample <= '0;
      dly_pos    <= '0;
      dly_gate   <= 1'b0;
    end else begin
      dly_sample <= line[SRV_DELAY-1].sample;
      dly_gate   <= line[SRV_DELAY-1].gate;
      for (int lane = 0; lane < LANES; lane++) begin
        dly_pos[lane] <= line[SRV_DELAY-1].acc + lane_offset[lane];
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert_step_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) !start |=> $stable(
      step_q
  ) && $stable(
      lane_step
  ));

  assert_acc_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !start |=> (acc == $past(
      acc
  ) + $past(
      clock_step
  )));

  // Shadow of the gate and of lane 0 over the delay line's length
  logic [SRV_DELAY:0]            gate_shadow;
  logic [SRV_DELAY:0][SMP_W-1:0] lane_shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_shadow <= '0;
      lane_shadow <= '0;
    end else begin
      gate_shadow <= {gate_shadow[SRV_DELAY-1:0], in_gate};
      lane_shadow <= {lane_shadow[SRV_DELAY-1:0], in_sample[0]};
    end
  end

  assert_delay_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dly_gate == gate_shadow[SRV_DELAY]) && (dly_sample[0] == lane_shadow[SRV_DELAY]));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    assert_lane_position :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (pre_pos[lane] == $past(
        acc
    ) + $past(
        lane_step[lane]
    )));
  end
`endif

endmodule
