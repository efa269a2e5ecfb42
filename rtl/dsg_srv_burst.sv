// Servo burst windows and magnitudes

module dsg_srv_burst
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  dsg_srv_fmt_t                                 fmt,
    input  logic                                         clear,
    input  logic                                         sam_found,
    input  logic         [ SRV_BIT_W-1:0]                sam_pos,
    output logic         [ SRV_BIT_W-1:0]                win_first,
    output logic         [ SRV_BIT_W-1:0]                win_end,
    output logic                                         win_arm,
    output dsg_srv_tag_e                                 win_tag,
    input  logic                                         win_close,
    input  logic                                         mag_valid,
    input  logic         [ SRV_MAG_W-1:0]                mag,
    input  dsg_srv_tag_e                                 mag_tag,
    output logic         [SRV_BURSTS-1:0][SRV_MAG_W-1:0] burst,
    output logic         [SRV_BURSTS-1:0]                burst_valid
);

  localparam int unsigned OFFSET_W = SRV_BIT_W - 2;

  // Form the window offsets from the SAM's first servo bit, two adds a stage
  logic [OFFSET_W-1:0] field_span;
  logic [OFFSET_W-1:0] gap_span;
  logic [OFFSET_W-1:0] inner_span;
  logic [OFFSET_W-1:0] edge_span;
  logic [OFFSET_W-1:0] first_offset;
  logic [OFFSET_W-1:0] end_offset;
  logic [OFFSET_W-1:0] pitch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_span   <= '0;
      gap_span     <= '0;
      inner_span   <= '0;
      edge_span    <= '0;
      first_offset <= '0;
      end_offset   <= '0;
      pitch        <= '0;
    end else begin
      field_span   <= (OFFSET_W'(fmt.sam_len) + OFFSET_W'(fmt.track_bits)) << 1;
      gap_span     <= (OFFSET_W'(fmt.wedge_bits) << 1) + OFFSET_W'(fmt.burst_gap);
      inner_span   <= OFFSET_W'(fmt.burst_len) - OFFSET_W'(fmt.burst_edge);
      edge_span    <= OFFSET_W'(fmt.burst_edge);
      first_offset <= field_span + gap_span + edge_span;
      end_offset   <= field_span + gap_span + inner_span;
      pitch        <= OFFSET_W'(fmt.burst_len) + OFFSET_W'(fmt.burst_gap);
    end
  end

  // Set burst A's window from the SAM and step through B to D on each close
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_arm   <= 1'b0;
      win_first <= '0;
      win_end   <= '0;
      win_tag   <= SRV_TAG_BURST_A;
    end else if (clear) begin
      win_arm   <= 1'b0;
      win_first <= '0;
      win_end   <= '0;
      win_tag   <= SRV_TAG_BURST_A;
    end else if (sam_found) begin
      win_arm   <= 1'b1;
      win_first <= sam_pos + SRV_BIT_W'(first_offset);
      win_end   <= sam_pos + SRV_BIT_W'(end_offset);
      win_tag   <= SRV_TAG_BURST_A;
    end else if (win_arm && win_close) begin
      win_first <= win_first + SRV_BIT_W'(pitch);
      win_end   <= win_end + SRV_BIT_W'(pitch);
      if (win_tag == SRV_TAG_BURST_D) begin
        win_arm <= 1'b0;
      end else begin
        win_tag <= dsg_srv_tag_e'(win_tag + SRV_TAG_W'(1));
      end
    end
  end

  // Keep each burst's magnitude. The outputs include the magnitude that
  // leaves the CORDIC in this clock, so that a result written at the end of
  // the clock carries it.
  logic [SRV_BURSTS-1:0]                burst_held;
  logic [SRV_BURSTS-1:0][SRV_MAG_W-1:0] burst_q;
  logic [SRV_BURSTS-1:0]                burst_in;

  always_comb begin
    for (int index = 0; index < SRV_BURSTS; index++) begin
      burst_in[index] = mag_valid &&
          (mag_tag == dsg_srv_tag_e'(SRV_TAG_W'(SRV_TAG_BURST_A) + SRV_TAG_W'(index)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_held <= '0;
      burst_q    <= '0;
    end else if (clear) begin
      burst_held <= '0;
      burst_q    <= '0;
    end else begin
      for (int index = 0; index < SRV_BURSTS; index++) begin
        if (burst_in[index]) begin
          burst_held[index] <= 1'b1;
          burst_q[index]    <= mag;
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < SRV_BURSTS; index++) begin
      burst_valid[index] = burst_held[index] || burst_in[index];
      burst[index]       = burst_in[index] ? mag : burst_q[index];
    end
  end

`ifndef SYNTHESIS
  a_window_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    win_arm |-> ((win_tag != SRV_TAG_PRE) && (win_first < win_end)))
  else $error("burst window out of order or empty");

  a_bursts_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    mag_valid && (mag_tag != SRV_TAG_PRE) && (mag_tag != SRV_TAG_BURST_A) |->
      burst_held[2'(mag_tag - SRV_TAG_BURST_B)])
  else $error("burst magnitude ahead of the burst before it");

  a_burst_once :
  assert property (@(posedge clk) disable iff (!rst_n) ((burst_in & burst_held) == '0))
  else $error("second magnitude for one burst in a wedge");
`endif

endmodule
