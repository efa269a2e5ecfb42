// Decoder cover points

module dsg_cover_ldpc
  import dsg_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input dsg_dec_req_t req,
    input dsg_dec_rsp_t rsp
);

  logic [ITER_W-1:0] limit;
  logic              early;

  // Keep the iteration limit of the running decode, zero meaning one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit <= ITER_W'(1);
    end else if (req.start && !req.cancel) begin
      limit <= (req.desc.iter_local == '0) ? ITER_W'(1) : req.desc.iter_local;
    end
  end

  assign early = rst_n && rsp.done && !rsp.aborted && rsp.converged && rsp.local_iters < limit;

  // Early termination at each iteration count
  early_stop_1 :
  cover property (@(posedge clk) early && rsp.local_iters == 4'd1);
  early_stop_2 :
  cover property (@(posedge clk) early && rsp.local_iters == 4'd2);
  early_stop_3 :
  cover property (@(posedge clk) early && rsp.local_iters == 4'd3);
  early_stop_4_or_more :
  cover property (@(posedge clk) early && rsp.local_iters >= 4'd4);

endmodule

bind dsg_ldpc dsg_cover_ldpc u_cover_ldpc (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .rsp  (rsp)
);
