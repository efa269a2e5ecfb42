// Detector running-set cover points

module dsg_cover_det
  import dsg_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input dsg_det_req_t req,
    input dsg_det_rsp_t rsp
);

  logic                  first_start;
  logic                  zone_valid;
  logic [ZONE_IDX_W-1:0] zone_id;
  logic                  marked_running;
  logic                  marked_cancelled;

  assign first_start = rst_n && req.start && !req.cancel && req.desc.global_iter == '0;

  // Follow the zone of the last first pass and the fate of a marked first pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zone_valid       <= 1'b0;
      zone_id          <= '0;
      marked_running   <= 1'b0;
      marked_cancelled <= 1'b0;
    end else begin
      if (first_start) begin
        zone_valid       <= 1'b1;
        zone_id          <= req.desc.zone_id;
        marked_running   <= req.desc.reload;
        marked_cancelled <= 1'b0;
      end else if (req.cancel && marked_running) begin
        marked_running   <= 1'b0;
        marked_cancelled <= 1'b1;
      end else if (rsp.done) begin
        marked_running <= 1'b0;
      end
    end
  end

  // Marked first pass of another zone, and of the same zone again
  det_reload_zone :
  cover property (@(posedge clk) first_start && req.desc.reload && zone_valid &&
                  req.desc.zone_id != zone_id);
  det_reload_same_zone :
  cover property (@(posedge clk) first_start && req.desc.reload && zone_valid &&
                  req.desc.zone_id == zone_id);

  // First pass after a marked first pass that was cancelled
  det_reload_cancelled :
  cover property (@(posedge clk) first_start && marked_cancelled);

endmodule

bind dsg_det dsg_cover_det u_cover_det (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .rsp  (rsp)
);
