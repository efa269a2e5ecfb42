// Circulant rotator

module dsg_ldpc_rotate #(
    parameter  int unsigned ELEM_W = 8,
    parameter  int unsigned COUNT  = 256,
    localparam int unsigned ROT_W  = $clog2(COUNT)
) (
    input  logic                         clk,
    input  logic [COUNT-1:0][ELEM_W-1:0] in_data,
    input  logic [ROT_W-1:0]             shift,
    output logic [COUNT-1:0][ELEM_W-1:0] out_data
);

  localparam int unsigned WORD_W = COUNT * ELEM_W;

  logic [2*WORD_W-1:0] doubled;
  logic [  WORD_W-1:0] rotated;

  // Rotate through a doubled word, out[i] = in[(i + shift) mod COUNT]
  assign doubled = {in_data, in_data};
  assign rotated = WORD_W'(doubled >> (32'(shift) * ELEM_W));

  // Register the rotated word
  always_ff @(posedge clk) begin
    out_data <= rotated;
  end

endmodule
