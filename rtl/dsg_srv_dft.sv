// Servo DFT engine

module dsg_srv_dft
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
  import dsg_srv_table_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic         [CFG.lanes-1:0][    SMP_W-1:0] sample,
    input  logic         [CFG.lanes-1:0][SRV_POS_W-1:0] pos,
    input  logic                                        gate,
    input  logic         [SRV_BIT_W-1:0]                win_first,
    input  logic         [SRV_BIT_W-1:0]                win_end,
    input  logic                                        win_arm,
    input  dsg_srv_tag_e                                win_tag,
    output logic                                        win_close,
    output logic signed  [SRV_SUM_W-1:0]                sum_i,
    output logic signed  [SRV_SUM_W-1:0]                sum_q,
    output logic                                        done,
    output dsg_srv_tag_e                                done_tag
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned GROUPS = LANES / 4;
  localparam int unsigned WAVE_W = SRV_TABLE_W + 1;
  localparam int unsigned GROUP_W = SRV_PROD_W + 2;
  localparam int unsigned INDEX_W = $clog2(SRV_QUARTER);

  typedef logic signed [WAVE_W-1:0] wave_t;
  typedef logic signed [SRV_PROD_W-1:0] prod_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [SRV_SUM_W-1:0] sum_t;

  // Signed wave value of a phase index
  function automatic wave_t wave(input logic [SRV_PHI_W-1:0] phi);
    logic [INDEX_W-1:0] index;
    logic [SRV_TABLE_W-1:0] value;
    index = phi[INDEX_W-1:0];
    value = phi[INDEX_W] ? SRV_SIN_QUARTER[~index] : SRV_SIN_QUARTER[index];
    return phi[SRV_PHI_W-1] ? -wave_t'(value) : wave_t'(value);
  endfunction

  // Window flags of the input clock
  logic [    LANES-1:0] in_window;
  logic                 any_in;
  logic                 opened;
  logic                 open_first;
  logic [SRV_BIT_W-1:0] lane0_bit;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_window[lane] = win_arm && gate && (pos[lane][SRV_POS_W-1-:SRV_BIT_W] >= win_first) &&
          (pos[lane][SRV_POS_W-1-:SRV_BIT_W] < win_end);
    end
  end

  assign lane0_bit = pos[0][SRV_POS_W-1-:SRV_BIT_W];
  assign any_in = |in_window;
  assign open_first = !opened && any_in;
  assign win_close = win_arm && opened && gate && (lane0_bit >= win_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened <= 1'b0;
    end else if (!win_arm || win_close) begin
      opened <= 1'b0;
    end else if (any_in) begin
      opened <= 1'b1;
    end
  end

  // Register the wave values and the windowed samples
  logic         [LANES-1:0][SMP_W-1:0] table_sample;
  wave_t        [LANES-1:0]            table_cos;
  wave_t        [LANES-1:0]            table_sin;
  logic                                table_first;
  logic                                table_close;
  dsg_srv_tag_e                        table_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_sample <= '0;
      table_cos    <= '0;
      table_sin    <= '0;
      table_first  <= 1'b0;
      table_close  <= 1'b0;
      table_tag    <= SRV_TAG_PRE;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        table_sample[lane] <= in_window[lane] ? sample[lane] : '0;
        table_sin[lane] <= wave(pos[lane][SRV_FRAC_W+1-:SRV_PHI_W]);
        table_cos[lane] <= wave(pos[lane][SRV_FRAC_W+1-:SRV_PHI_W] + SRV_PHI_W'(SRV_QUARTER));
      end
      table_first <= open_first;
      table_close <= win_close;
      if (win_close) begin
        table_tag <= win_tag;
      end
    end
  end

  // Multiply
  prod_t        [LANES-1:0] prod_i;
  prod_t        [LANES-1:0] prod_q;
  logic                     prod_first;
  logic                     prod_close;
  dsg_srv_tag_e             prod_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_i     <= '0;
      prod_q     <= '0;
      prod_first <= 1'b0;
      prod_close <= 1'b0;
      prod_tag   <= SRV_TAG_PRE;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        prod_i[lane] <= prod_t'($signed(table_sample[lane]) * table_cos[lane]);
        prod_q[lane] <= prod_t'($signed(table_sample[lane]) * table_sin[lane]);
      end
      prod_first <= table_first;
      prod_close <= table_close;
      prod_tag   <= table_tag;
    end
  end

  // Add groups of four lanes
  group_t       [GROUPS-1:0] group_i;
  group_t       [GROUPS-1:0] group_q;
  logic                      group_first;
  logic                      group_close;
  dsg_srv_tag_e              group_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_i     <= '0;
      group_q     <= '0;
      group_first <= 1'b0;
      group_close <= 1'b0;
      group_tag   <= SRV_TAG_PRE;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        group_i[group] <= (group_t'(prod_i[4*group]) + group_t'(prod_i[4*group+1])) +
            (group_t'(prod_i[4*group+2]) + group_t'(prod_i[4*group+3]));
        group_q[group] <= (group_t'(prod_q[4*group]) + group_t'(prod_q[4*group+1])) +
            (group_t'(prod_q[4*group+2]) + group_t'(prod_q[4*group+3]));
      end
      group_first <= prod_first;
      group_close <= prod_close;
      group_tag   <= prod_tag;
    end
  end

  // Add the groups and accumulate
  sum_t clock_i;
  sum_t clock_q;

  always_comb begin
    clock_i = '0;
    clock_q = '0;
    for (int group = 0; group < GROUPS; group++) begin
      clock_i = clock_i + sum_t'(group_i[group]);
      clock_q = clock_q + sum_t'(group_q[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_i    <= '0;
      sum_q    <= '0;
      done     <= 1'b0;
      done_tag <= SRV_TAG_PRE;
    end else begin
      sum_i    <= (group_first ? '0 : sum_i) + clock_i;
      sum_q    <= (group_first ? '0 : sum_q) + clock_q;
      done     <= group_close;
      done_tag <= group_tag;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert_done_apart :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  assert_close_apart :
  assert property (@(posedge clk) disable iff (!rst_n) win_close |=> !win_close);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    assert_window_bounds :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_window[lane] |->
        (pos[lane][SRV_POS_W-1-:SRV_BIT_W] >= win_first) &&
        (pos[lane][SRV_POS_W-1-:SRV_BIT_W] < win_end) && gate);

    assert_sample_outside_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      !in_window[lane] |=> (table_sample[lane] == '0));
  end

  assert_close_adds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) win_close |-> !any_in);
`endif

endmodule
