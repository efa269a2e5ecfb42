// Check-node units, two-minimum tracking

module dsg_ldpc_cnu
  import dsg_pkg::*;
#(
    parameter  int unsigned MIN_W = MSG_W - 1,
    parameter  int unsigned IDX_W = 6,
    localparam int unsigned CMP_W = 1 + IDX_W + 2 * MIN_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  logic                        in_valid,
    input  logic                        in_first,
    input  logic                        in_last,
    input  logic [IDX_W-1:0]            in_pos,
    input  logic [ CIRC-1:0][MIN_W-1:0] in_mag,
    input  logic [ CIRC-1:0]            in_sign,
    output logic                        fin_valid,
    output logic [ CIRC-1:0][CMP_W-1:0] fin
);

  logic [CIRC-1:0][CMP_W-1:0] acc;
  logic [CIRC-1:0][CMP_W-1:0] acc_next;

  // Merge one circulant into the running minima
  always_comb begin
    for (int i = 0; i < CIRC; i++) begin
      logic [MIN_W-1:0] min1;
      logic [MIN_W-1:0] min2;
      logic [IDX_W-1:0] idx;
      logic             total_sign;
      {total_sign, idx, min2, min1} = acc[i];
      if (in_first) begin
        min1 = in_mag[i];
        min2 = '1;
        idx = in_pos;
        total_sign = in_sign[i];
      end else begin
        total_sign = total_sign ^ in_sign[i];
        if (in_mag[i] < min1) begin
          min2 = min1;
          min1 = in_mag[i];
          idx  = in_pos;
        end else if (in_mag[i] < min2) begin
          min2 = in_mag[i];
        end
      end
      acc_next[i] = {total_sign, idx, min2, min1};
    end
  end

  // Hold the running minima of the layer
  always_ff @(posedge clk) begin
    if (in_valid) begin
      acc <= acc_next;
    end
  end

  // Hand the finished layer to the write side
  always_ff @(posedge clk) begin
    if (in_valid && in_last) begin
      fin <= acc_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid <= 1'b0;
    end else begin
      fin_valid <= in_valid && in_last && !flush;
    end
  end

`ifndef SYNTHESIS
  positions_ascend :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid && !in_first) |-> (in_pos != '0));
`endif

endmodule
