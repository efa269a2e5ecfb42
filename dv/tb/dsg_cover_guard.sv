// Equalizer guard cover points

module dsg_cover_guard
  import dsg_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input dsg_loop_ctl_t loop_ctl,
    input logic          tone,
    input logic          runaway
);

  logic tone_q;
  logic gate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_q <= 1'b0;
      gate_q <= 1'b0;
    end else begin
      tone_q <= tone;
      gate_q <= loop_ctl.gate;
    end
  end

  // Tone guard holds, then lets go inside the data field
  tone_hold :
  cover property (@(posedge clk) rst_n && tone && !tone_q);
  tone_release :
  cover property (@(posedge clk) rst_n && !tone && tone_q && loop_ctl.data_field);

  // Gate fall with the runaway freeze set restores the saved taps
  runaway_restore :
  cover property (@(posedge clk) rst_n && runaway && gate_q && !loop_ctl.gate);

endmodule

bind dsg_eq_guard dsg_cover_guard u_cover_guard (
    .clk     (clk),
    .rst_n   (rst_n),
    .loop_ctl(loop_ctl),
    .tone    (tone),
    .runaway (runaway)
);
