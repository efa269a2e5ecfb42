// Servo demodulator cover points

module dsg_cover_srv
  import dsg_srv_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input dsg_srv_fmt_t                     fmt,
    input logic            [SRV_STEP_W-1:0] step,
    input logic                             srv_hold,
    input logic                             srv_idle,
    input logic                             res_send,
    input dsg_srv_result_t                  res,
    input logic                             res_busy,
    input logic                             end_valid
);

  localparam int unsigned EDGE_W = SRV_BIT_W + 1;
  localparam logic [SRV_STEP_W-1:0] STEP_4 = 16'h4000;
  localparam logic [SRV_STEP_W-1:0] STEP_16 = 16'h1000;

  logic                        sent;
  logic                        sam_sent;
  logic                        drop_sent;
  logic                        hold_q;
  logic                        hold_rise;
  logic           [       1:0] idle_q;
  logic           [EDGE_W-1:0] window_low;
  logic           [EDGE_W-1:0] window_high;
  logic           [EDGE_W-1:0] sam_at;
  logic           [EDGE_W+1:0] sam_reach;
  dsg_srv_valid_t              drop_valid;

  assign sent       = rst_n && res_send;
  assign sam_sent   = sent && res.valid.sam;
  assign drop_sent  = sent && (res.status == SRV_GATE_DROP);
  assign hold_rise  = rst_n && srv_hold && !hold_q;
  assign sam_at     = EDGE_W'(res.sam_pos);
  assign sam_reach  = {(EDGE_W'(fmt.sam_window) + EDGE_W'(2)) >> 2, 2'b00};
  assign drop_valid = res.valid;

  // Keep the first and last SAM place of the wedge, taken in the clock the hold rises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q      <= 1'b0;
      idle_q      <= '1;
      window_low  <= '0;
      window_high <= '0;
    end else begin
      hold_q <= srv_hold;
      idle_q <= {idle_q[0], srv_idle};
      if (hold_rise) begin
        window_low  <= EDGE_W'(fmt.pre_len) - EDGE_W'(sam_reach);
        window_high <= EDGE_W'(fmt.pre_len) + EDGE_W'(sam_reach);
      end
    end
  end

  // Status of each result
  srv_status_ok :
  cover property (@(posedge clk) sent && (res.status == SRV_OK));
  srv_status_refused :
  cover property (@(posedge clk) sent && (res.status == SRV_REFUSED));
  srv_status_sam_missed :
  cover property (@(posedge clk) sent && (res.status == SRV_SAM_MISSED));
  srv_status_gate_drop :
  cover property (@(posedge clk) drop_sent);

  // SAM alignment, the parity of its first servo bit
  srv_sam_align_even :
  cover property (@(posedge clk) sam_sent && !res.sam_pos[0]);
  srv_sam_align_odd :
  cover property (@(posedge clk) sam_sent && res.sam_pos[0]);

  // SAM at the first and last place of the search
  srv_sam_window_low :
  cover property (@(posedge clk) sam_sent && !window_low[EDGE_W-1] && (sam_at == window_low));
  srv_sam_window_high :
  cover property (@(posedge clk) sam_sent && (sam_at == window_high));

  // Field in which the gate fell, read from the fields completed before it
  srv_drop_preamble :
  cover property (@(posedge clk) drop_sent && (drop_valid == '0));
  srv_drop_sam :
  cover property (@(posedge clk) drop_sent && drop_valid.amp && !drop_valid.sam);
  srv_drop_track :
  cover property (@(posedge clk) drop_sent && drop_valid.sam && !drop_valid.track);
  srv_drop_wedge :
  cover property (@(posedge clk) drop_sent && drop_valid.track && !drop_valid.wedge);
  srv_drop_burst_a :
  cover property (@(posedge clk) drop_sent && drop_valid.wedge && (drop_valid.burst == 4'b0000));
  srv_drop_burst_b :
  cover property (@(posedge clk) drop_sent && (drop_valid.burst == 4'b0001));
  srv_drop_burst_c :
  cover property (@(posedge clk) drop_sent && (drop_valid.burst == 4'b0011));
  srv_drop_burst_d :
  cover property (@(posedge clk) drop_sent && (drop_valid.burst == 4'b0111));

  // Result written while the crossing still holds the previous one
  srv_result_held :
  cover property (@(posedge clk) rst_n && end_valid && res_busy);

  // Wedge taken in the first clock the unit is idle again. The gate was low
  // in the clock before the rise, so srv_idle was low there only because the
  // unit was not yet idle.
  srv_take_first_idle :
  cover property (@(posedge clk) hold_rise && !idle_q[1]);

  // NCO at 4 and 16 samples per servo bit
  srv_nco_4 :
  cover property (@(posedge clk) hold_rise && (step == STEP_4));
  srv_nco_16 :
  cover property (@(posedge clk) hold_rise && (step == STEP_16));

endmodule

bind dsg_srv dsg_cover_srv u_cover_srv (
    .clk      (clk),
    .rst_n    (rst_n),
    .fmt      (fmt),
    .step     (step),
    .srv_hold (srv_hold),
    .srv_idle (srv_idle),
    .res_send (res_send),
    .res      (res),
    .res_busy (res_busy),
    .end_valid(end_valid)
);
