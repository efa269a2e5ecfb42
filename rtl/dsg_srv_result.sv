// Servo result assembly

module dsg_srv_result
  import dsg_srv_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               end_valid,
    input  dsg_srv_status_e                                    end_status,
    input  dsg_srv_valid_t                                     valid,
    input  logic            [    SRV_BIT_W-1:0]                sam_pos,
    input  logic            [SRV_TRACK_MAX-1:0]                track,
    input  logic            [SRV_WEDGE_MAX-1:0]                wedge,
    input  logic            [   SRV_BURSTS-1:0][SRV_MAG_W-1:0] burst,
    input  logic            [    SRV_MAG_W-1:0]                amp,
    input  logic                                               reader,
    input  logic                                               res_busy,
    output logic                                               res_send,
    output dsg_srv_result_t                                    res
);

  // Mask the valid bits by status
  dsg_srv_valid_t  valid_next;
  dsg_srv_result_t res_next;

  always_comb begin
    valid_next = valid;
    if (end_status == SRV_REFUSED) begin
      valid_next = '0;
    end else if (end_status == SRV_SAM_MISSED) begin
      valid_next     = '0;
      valid_next.amp = valid.amp;
    end
  end

  // Zero every field that is not valid
  always_comb begin
    res_next.reader  = reader;
    res_next.status  = end_status;
    res_next.valid   = valid_next;
    res_next.sam_pos = valid_next.sam ? sam_pos : '0;
    res_next.track   = valid_next.track ? track : '0;
    res_next.wedge   = valid_next.wedge ? wedge : '0;
    res_next.amp     = valid_next.amp ? amp : '0;
    for (int index = 0; index < SRV_BURSTS; index++) begin
      res_next.burst[index] = valid_next.burst[index] ? burst[index] : '0;
    end
  end

  // Hold the result until the crossing is free. The send is a register, set
  // in a clock that sees the crossing free, because the crossing's busy flag
  // never rises without a send and a registered port keeps the unit's
  // outputs off its inputs.
  logic res_pending;
  logic held_next;

  assign held_next = end_valid || (res_pending && !res_send);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_pending <= 1'b0;
      res_send    <= 1'b0;
      res         <= '0;
    end else begin
      res_pending <= held_next;
      res_send    <= held_next && !res_busy;
      if (end_valid) begin
        res <= res_next;
      end
    end
  end

`ifndef SYNTHESIS
  a_send_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) res_send |-> !res_busy)
  else $error("result sent while the crossing is busy");

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> !(res_pending && !res_send))
  else $error("result written over one not yet sent");

  a_ok_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    (end_valid && (end_status == SRV_OK)) |-> (res_next.valid == '1))
  else $error("result with status OK and a field missing");
`endif

endmodule
