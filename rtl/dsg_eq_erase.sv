// Erasure marks of the equalizer outputs

module dsg_eq_erase
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 dfe_valid,
    input  logic [CFG.lanes-1:0] dfe_erasure,
    input  logic                 ta_erase,
    output logic [CFG.lanes-1:0] eq_erasure
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned TAPS = CFG.taps;
  localparam int unsigned HISTORY = TAPS - 1;
  localparam int unsigned WINDOW = LANES + HISTORY;
  localparam int unsigned SPAN_CLOCKS = 4;
  localparam int unsigned PREVIOUS = (HISTORY + LANES - 1) / LANES;

  // Widen the clip marks over each output's FIR input window
  logic [HISTORY-1:0] clip_history;
  logic [ WINDOW-1:0] clip_window;
  logic [  LANES-1:0] clip_wide;

  always_comb begin
    for (int j = 0; j < HISTORY; j++) begin
      clip_window[j] = clip_history[j];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      clip_window[HISTORY+lane] = dfe_erasure[lane];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      clip_wide[lane] = |clip_window[lane+:TAPS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_history <= '0;
    end else if (dfe_valid) begin
      clip_history <= clip_window[WINDOW-1-:HISTORY];
    end
  end

  // Carry the clip marks and the valid flag down the FIR pipeline
  logic [2:0][LANES-1:0] clip_line;
  logic [2:0]            valid_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_line  <= '0;
      valid_line <= '0;
    end else begin
      clip_line[0]  <= clip_wide;
      valid_line[0] <= dfe_valid;
      for (int stage = 1; stage < 3; stage++) begin
        clip_line[stage]  <= clip_line[stage-1];
        valid_line[stage] <= valid_line[stage-1];
      end
    end
  end

  // Keep the erase state of the last clocks. The window that closes three
  // clocks after a sample's own clock is known in the clock its output is
  // written, so the span is formed here without delaying the samples.
  logic [SPAN_CLOCKS-2:0] erase_line;
  logic                   span;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erase_line <= '0;
    end else begin
      erase_line <= {erase_line[SPAN_CLOCKS-3:0], ta_erase};
    end
  end

  assign span = ta_erase || (|erase_line);

  // Keep the spans of the earlier valid clocks that the FIR reaches
  logic [PREVIOUS-1:0] span_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_prev <= '0;
    end else if (valid_line[2]) begin
      span_prev[0] <= span;
      for (int back = 1; back < PREVIOUS; back++) begin
        span_prev[back] <= span_prev[back-1];
      end
    end
  end

  // Mark each output touched by a marked sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_erasure <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic marked;
        marked = clip_line[2][lane] || span;
        for (int back = 0; back < PREVIOUS; back++) begin
          if (lane + back * LANES < HISTORY) begin
            marked = marked || span_prev[back];
          end
        end
        eq_erasure[lane] <= marked;
      end
    end
  end

`ifndef SYNTHESIS
  // Shadow of the clip marks for the checks
  logic [3:0][LANES-1:0] clip_q;
  logic [3:0]            settle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_q <= '0;
      settle <= '0;
    end else begin
      clip_q <= {clip_q[2:0], dfe_erasure};
      settle <= {settle[2:0], 1'b1};
    end
  end

  // Assertions
  assert_clip_marks_output :
  assert property (@(posedge clk) disable iff (!rst_n)
    settle[3] |-> ((clip_q[3] & ~eq_erasure) == '0));

  assert_span_marks_clock :
  assert property (@(posedge clk) disable iff (!rst_n) (settle[3] && $past(
      span
  )) |-> (eq_erasure == '1));
`endif

endmodule
