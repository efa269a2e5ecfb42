// Check message from the compressed form

module dsg_ldpc_msg
  import dsg_pkg::*;
#(
    parameter  int unsigned MIN_W = MSG_W - 1,
    parameter  int unsigned IDX_W = 6,
    localparam int unsigned CMP_W = 1 + IDX_W + 2 * MIN_W
) (
    input  logic [ CIRC-1:0][CMP_W-1:0] cmp,
    input  logic [ CIRC-1:0]            edge_sign,
    input  logic [IDX_W-1:0]            pos,
    input  logic                        zero,
    output logic [ CIRC-1:0][MSG_W-1:0] msg
);

  // Pick a minimum and apply the sign; the stored minima already lack the offset
  always_comb begin
    for (int i = 0; i < CIRC; i++) begin
      logic [MIN_W-1:0] min1;
      logic [MIN_W-1:0] min2;
      logic [IDX_W-1:0] idx;
      logic             total_sign;
      logic [MIN_W-1:0] mag;
      {total_sign, idx, min2, min1} = cmp[i];
      mag = (idx == pos) ? min2 : min1;
      if (zero) begin
        msg[i] = '0;
      end else if (total_sign ^ edge_sign[i]) begin
        msg[i] = -{1'b0, mag};
      end else begin
        msg[i] = {1'b0, mag};
      end
    end
  end

endmodule
