// Decoder read-side datapath

module dsg_ldpc_qcalc
  import dsg_pkg::*;
#(
    parameter  int unsigned MIN_W = MSG_W - 1,
    parameter  int unsigned IDX_W = 6,
    localparam int unsigned CMP_W = 1 + IDX_W + 2 * MIN_W,
    localparam int unsigned ROT_W = $clog2(CIRC)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        stage1_valid,
    input  logic                        stage1_first,
    input  logic [ROT_W-1:0]            stage1_shift,
    input  logic [ CIRC-1:0][APP_W-1:0] app_data,
    input  logic [ CIRC-1:0]            sign_data,
    input  logic [ CIRC-1:0][CMP_W-1:0] cmp_data,
    input  logic [IDX_W-1:0]            stage2_pos,
    input  logic                        stage2_zero,
    input  logic                        stage3_valid,
    output logic [ CIRC-1:0][APP_W-1:0] stage4_q,
    output logic [ CIRC-1:0]            stage4_decision,
    output logic [ CIRC-1:0][MIN_W-1:0] stage5_mag,
    output logic [ CIRC-1:0]            stage5_sign
);

  localparam logic [APP_W-1:0] MIN_HI = APP_W'((1 << MIN_W) - 1);

  logic [CIRC-1:0][APP_W-1:0] stage2_app;
  logic [CIRC-1:0]            stage2_sign;
  logic [CIRC-1:0][CMP_W-1:0] msg_old;
  logic [CIRC-1:0][MSG_W-1:0] stage2_msg;
  logic [CIRC-1:0][APP_W-1:0] stage3_app;
  logic [CIRC-1:0][MSG_W-1:0] stage3_msg;
  logic [CIRC-1:0][APP_W-1:0] stage4_mag;

  // Rotate the APP column into check order
  dsg_ldpc_rotate #(
      .ELEM_W(APP_W),
      .COUNT (CIRC)
  ) u_rotate (
      .clk     (clk),
      .in_data (app_data),
      .shift   (stage1_shift),
      .out_data(stage2_app)
  );

  // Hold the edge signs and the layer's old messages
  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      stage2_sign <= sign_data;
    end
    if (stage1_valid && stage1_first) begin
      msg_old <= cmp_data;
    end
  end

  // Form the old messages
  dsg_ldpc_msg #(
      .MIN_W(MIN_W),
      .IDX_W(IDX_W)
  ) u_msg (
      .cmp      (msg_old),
      .edge_sign(stage2_sign),
      .pos      (stage2_pos),
      .zero     (stage2_zero),
      .msg      (stage2_msg)
  );

  always_ff @(posedge clk) begin
    stage3_app <= stage2_app;
    stage3_msg <= stage2_msg;
  end

  // Subtract the old message
  // No saturation is needed here. A column has at most four circulants and a message at most 15,
  // so an APP value stays within 32 + 4 x 15 = 92 and a Q value within 77.
  always_ff @(posedge clk) begin
    if (stage3_valid) begin
      for (int i = 0; i < CIRC; i++) begin
        stage4_q[i]        <= stage3_app[i] - APP_W'($signed(stage3_msg[i]));
        stage4_decision[i] <= stage3_app[i][APP_W-1];
      end
    end
  end

  // Clip magnitudes for the check-node units
  always_comb begin
    for (int i = 0; i < CIRC; i++) begin
      stage4_mag[i] = stage4_q[i][APP_W-1] ? -stage4_q[i] : stage4_q[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < CIRC; i++) begin
      stage5_mag[i]  <= (stage4_mag[i] > MIN_HI) ? MIN_HI[MIN_W-1:0] : stage4_mag[i][MIN_W-1:0];
      stage5_sign[i] <= stage4_q[i][APP_W-1];
    end
  end

`ifndef SYNTHESIS
  localparam logic signed [APP_W:0] APP_HI = (APP_W + 1)'((1 << (APP_W - 1)) - 1);
  logic [CIRC-1:0] q_overflow;

  always_comb begin
    for (int i = 0; i < CIRC; i++) begin
      logic signed [APP_W:0] q;
      q = (APP_W + 1)'($signed(stage3_app[i])) - (APP_W + 1)'($signed(stage3_msg[i]));
      q_overflow[i] = (q > APP_HI) || (q < -APP_HI);
    end
  end

  q_within_app_range :
  assert property (@(posedge clk) disable iff (!rst_n) stage3_valid |-> !(|q_overflow));
`endif

endmodule
