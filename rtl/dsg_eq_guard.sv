// Runaway and tone guards of the equalizer

module dsg_eq_guard
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  dsg_set_t                                 set,
    input  logic                                     set_load,
    input  dsg_loop_ctl_t                            loop_ctl,
    input  logic                                     eq_valid,
    input  logic          [CFG.lanes-1:0][ EQ_W-1:0] eq_level,
    input  logic          [CFG.lanes-1:0][ERR_W-1:0] eq_err,
    input  logic          [CFG.lanes-1:0]            eq_erasure,
    output logic                                     runaway,
    output logic                                     tone
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned COUNT_W = 10;
  localparam int unsigned WINDOW_W = 6;
  localparam int unsigned TONE_PERIOD = 8;
  localparam int unsigned TONE_W = 8;

  // Count large errors in the data field
  logic [          LANES-1:0] over_1;
  logic                       over_field_1;
  logic                       over_valid_1;
  logic [$clog2(LANES+1)-1:0] over_count_2;
  logic                       over_field_2;
  logic                       over_valid_2;
  logic [       WINDOW_W-1:0] err_window;
  logic [        COUNT_W-1:0] err_count;
  logic [        COUNT_W-1:0] err_count_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_1       <= '0;
      over_field_1 <= 1'b0;
      over_valid_1 <= 1'b0;
    end else begin
      over_field_1 <= loop_ctl.data_field;
      over_valid_1 <= eq_valid;
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [ERR_W+1:0] err;
        logic signed [ERR_W+1:0] limit;
        err   = (ERR_W + 2)'($signed(eq_err[lane]));
        limit = $signed({2'b00, set.zone.eq_err_thresh});
        over_1[lane] <= eq_valid && loop_ctl.data_field && !eq_erasure[lane] &&
            ((err > limit) || (-err > limit));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_count_2 <= '0;
      over_field_2 <= 1'b0;
      over_valid_2 <= 1'b0;
    end else begin
      logic [$clog2(LANES+1)-1:0] count;
      count = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        count = count + $bits(count)'(over_1[lane]);
      end
      over_count_2 <= count;
      over_field_2 <= over_field_1;
      over_valid_2 <= over_valid_1;
    end
  end

  assign err_count_next = ((err_window == '0) ? '0 : err_count) + COUNT_W'(over_count_2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_window <= '0;
      err_count  <= '0;
      runaway    <= 1'b0;
    end else begin
      if (!over_field_2) begin
        err_window <= '0;
        err_count  <= '0;
      end else if (over_valid_2) begin
        err_window <= err_window + WINDOW_W'(1);
        err_count  <= err_count_next;
      end
      if (set_load || !loop_ctl.gate) begin
        runaway <= 1'b0;
      end else if (over_field_2 && over_valid_2 &&
                   (err_count_next > COUNT_W'(set.zone.eq_err_limit))) begin
        runaway <= 1'b1;
      end
    end
  end

  // Watch for periodic decisions
  logic [      TONE_PERIOD-1:0][EQ_W-1:0] level_history;
  logic [TONE_PERIOD+LANES-1:0][EQ_W-1:0] level_line;
  logic                                   tone_match;
  logic                                   tone_match_1;
  logic                                   tone_field_1;
  logic                                   tone_valid_1;
  logic [           TONE_W-1:0]           tone_count;

  always_comb begin
    for (int j = 0; j < TONE_PERIOD; j++) begin
      level_line[j] = level_history[j];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      level_line[TONE_PERIOD+lane] = eq_level[lane];
    end
    tone_match = eq_valid;
    for (int lane = 0; lane < LANES; lane++) begin
      if (eq_level[lane] != level_line[lane]) begin
        tone_match = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_history <= '0;
      tone_match_1  <= 1'b0;
      tone_field_1  <= 1'b0;
      tone_valid_1  <= 1'b0;
      tone_count    <= '0;
    end else begin
      if (eq_valid) begin
        for (int j = 0; j < TONE_PERIOD; j++) begin
          level_history[j] <= level_line[LANES+j];
        end
      end
      tone_match_1 <= tone_match;
      tone_field_1 <= loop_ctl.data_field;
      tone_valid_1 <= eq_valid;
      if (!tone_field_1) begin
        tone_count <= '0;
      end else if (tone_valid_1) begin
        if (!tone_match_1) begin
          tone_count <= '0;
        end else if (tone_count != '1) begin
          tone_count <= tone_count + TONE_W'(1);
        end
      end
    end
  end

  assign tone = loop_ctl.data_field && (set.zone.tone_window != '0) &&
      (tone_count >= set.zone.tone_window);

`ifndef SYNTHESIS
  // Assertions
  assert_runaway_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) (set_load || !loop_ctl.gate) |=> !runaway);

  assert_tone_in_field :
  assert property (@(posedge clk) disable iff (!rst_n) tone |-> loop_ctl.data_field);
`endif

endmodule
