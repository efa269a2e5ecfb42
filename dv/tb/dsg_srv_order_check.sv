// Servo result order checker

module dsg_srv_order_check
  import dsg_srv_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            set_valid,
    input logic            srv_gate,
    input logic            host_in_reset,
    input logic            acq_idle,
    input logic            wr_idle,
    input logic            srv_hold,
    input logic            srv_idle,
    input logic            res_send,
    input dsg_srv_result_t res
);

  localparam int unsigned TAG_W = 3;

  // Reference gate rules of the servo chapter
  logic             gate_reg;
  logic             gate_reg_next;
  logic             gate_q;
  logic             ref_idle;
  logic             ref_idle_next;
  logic             ref_owed;
  logic             ref_refused;
  logic             rise;
  logic             counted;
  logic             owed_after;
  logic             idle_expected;
  logic             after_reset;
  logic [TAG_W-1:0] gate_tag;
  logic [TAG_W-1:0] sent_tag;

  assign gate_reg_next = srv_gate || host_in_reset;
  assign rise = ref_idle && gate_reg && !gate_q;
  assign counted = rise && set_valid;
  assign owed_after = ref_owed && !res_send;
  assign ref_idle_next = ref_idle ? !counted : (!owed_after && !gate_reg);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_reg      <= 1'b1;
      gate_q        <= 1'b1;
      ref_idle      <= 1'b1;
      ref_owed      <= 1'b0;
      ref_refused   <= 1'b0;
      gate_tag      <= '0;
      sent_tag      <= '0;
      idle_expected <= 1'b0;
      after_reset   <= 1'b0;
    end else begin
      gate_reg      <= gate_reg_next;
      gate_q        <= host_in_reset || gate_reg;
      ref_idle      <= ref_idle_next;
      idle_expected <= ref_idle_next && !gate_reg_next;
      after_reset   <= 1'b1;

      // Count the gates that give a result
      if (counted) begin
        ref_owed    <= 1'b1;
        ref_refused <= !(acq_idle && wr_idle);
        gate_tag    <= gate_tag + TAG_W'(1);
      end else begin
        ref_owed <= owed_after;
      end

      // Count the results sent
      if (res_send) begin
        sent_tag <= sent_tag + TAG_W'(1);
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (!res_send || ref_owed);
      assert (!res_send || (TAG_W'(sent_tag + TAG_W'(1)) == gate_tag));
      assert (ref_owed || (sent_tag == gate_tag));
      assert (!(res_send && ref_refused) || (res.status == SRV_REFUSED));
      assert (!(res_send && !ref_refused) || (res.status != SRV_REFUSED));
      assert (!srv_hold || !ref_idle);
      assert (!srv_idle || (ref_idle && !ref_owed));
      assert (!after_reset || (srv_idle == idle_expected));
    end
  end
`else
  a_send_owed :
  assert property (@(posedge clk) disable iff (!rst_n) res_send |-> ref_owed)
  else $error("servo result sent with none owed");

  a_send_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_send |-> (TAG_W'(sent_tag + TAG_W'(1)) == gate_tag))
  else $error("servo result sent out of gate order");

  a_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_owed |-> (sent_tag == gate_tag))
  else $error("servo result lost");

  a_refused_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    (res_send && ref_refused) |-> (res.status == SRV_REFUSED))
  else $error("refused servo gate without status SRV_REFUSED");

  a_taken_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    (res_send && !ref_refused) |-> (res.status != SRV_REFUSED))
  else $error("taken servo gate with status SRV_REFUSED");

  a_hold_after_gate :
  assert property (@(posedge clk) disable iff (!rst_n) srv_hold |-> !ref_idle)
  else $error("servo hold without a taken gate");

  a_idle_after_send :
  assert property (@(posedge clk) disable iff (!rst_n) srv_idle |-> (ref_idle && !ref_owed))
  else $error("servo unit idle with a result owed");

  a_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n) after_reset |-> (srv_idle == idle_expected))
  else $error("servo idle differs from the gate rules");
`endif

endmodule

bind dsg_srv dsg_srv_order_check u_order_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .set_valid    (set_valid),
    .srv_gate     (srv_gate),
    .host_in_reset(host_in_reset),
    .acq_idle     (acq_idle),
    .wr_idle      (wr_idle),
    .srv_hold     (srv_hold),
    .srv_idle     (srv_idle),
    .res_send     (res_send),
    .res          (res)
);
