// Decoder write-side datapath

module dsg_ldpc_update
  import dsg_pkg::*;
#(
    parameter int unsigned MIN_W = MSG_W - 1,
    parameter int unsigned IDX_W = 6,
    localparam int unsigned CMP_W = 1 + IDX_W + 2 * MIN_W,
    localparam int unsigned ROT_W = $clog2(CIRC),
    localparam int unsigned Q_WORD_W = CIRC * (APP_W + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           load_msg,
    input  logic [    CIRC-1:0][CMP_W-1:0] fin,
    input  logic [Q_WORD_W-1:0]            stage1_q_word,
    input  logic [   IDX_W-1:0]            stage1_pos,
    input  logic                           stage2_valid,
    input  logic [   ROT_W-1:0]            stage3_back_shift,
    output logic [    CIRC-1:0]            stage2_sign,
    output logic [    CIRC-1:0]            stage3_diff,
    output logic [    CIRC-1:0][APP_W-1:0] stage4_app
);


  logic [CIRC-1:0][CMP_W-1:0] msg_new;
  logic [CIRC-1:0][APP_W-1:0] stage1_q;
  logic [CIRC-1:0]            stage1_sign;
  logic [CIRC-1:0]            stage1_decision;
  logic [CIRC-1:0][MSG_W-1:0] stage1_msg;
  logic [CIRC-1:0][APP_W-1:0] stage2_q;
  logic [CIRC-1:0][MSG_W-1:0] stage2_msg;
  logic [CIRC-1:0]            stage2_decision;
  logic [CIRC-1:0][APP_W-1:0] stage2_app;
  logic [CIRC-1:0][APP_W-1:0] stage3_app;

  // Take the layer's minima when its first Q value is read, after the previous layer's last
  always_ff @(posedge clk) begin
    if (load_msg) begin
      msg_new <= fin;
    end
  end

  // Unpack the replayed Q values and decisions as read
  always_comb begin
    for (int i = 0; i < CIRC; i++) begin
      stage1_q[i]        = stage1_q_word[i*APP_W+:APP_W];
      stage1_sign[i]     = stage1_q[i][APP_W-1];
      stage1_decision[i] = stage1_q_word[CIRC*APP_W+i];
    end
  end

  // Form the new messages
  dsg_ldpc_msg #(
      .MIN_W(MIN_W),
      .IDX_W(IDX_W)
  ) u_msg (
      .cmp      (msg_new),
      .edge_sign(stage1_sign),
      .pos      (stage1_pos),
      .zero     (1'b0),
      .msg      (stage1_msg)
  );

  always_ff @(posedge clk) begin
    stage2_q        <= stage1_q;
    stage2_msg      <= stage1_msg;
    stage2_decision <= stage1_decision;
    stage2_sign     <= stage1_sign;
  end

  // Add the new message and compare decisions, within range as on the read side
  always_comb begin
    for (int i = 0; i < CIRC; i++) begin
      stage2_app[i] = stage2_q[i] + APP_W'($signed(stage2_msg[i]));
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_valid) begin
      for (int i = 0; i < CIRC; i++) begin
        stage3_app[i]  <= stage2_app[i];
        stage3_diff[i] <= stage2_app[i][APP_W-1] ^ stage2_decision[i];
      end
    end
  end

  // Rotate the column back into bit order
  dsg_ldpc_rotate #(
      .ELEM_W(APP_W),
      .COUNT (CIRC)
  ) u_rotate (
      .clk     (clk),
      .in_data (stage3_app),
      .shift   (stage3_back_shift),
      .out_data(stage4_app)
  );

`ifndef SYNTHESIS
  localparam logic signed [APP_W:0] APP_HI = (APP_W + 1)'((1 << (APP_W - 1)) - 1);
  logic [CIRC-1:0] app_overflow;

  always_comb begin
    for (int i = 0; i < CIRC; i++) begin
      logic signed [APP_W:0] sum;
      sum = (APP_W + 1)'($signed(stage2_q[i])) + (APP_W + 1)'($signed(stage2_msg[i]));
      app_overflow[i] = (sum > APP_HI) || (sum < -APP_HI);
    end
  end

  app_within_range :
  assert property (@(posedge clk) disable iff (!rst_n) stage2_valid |-> !(|app_overflow));
`endif

endmodule
