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
  logic                  tag_valid;
  logic [ZONE_IDX_W-1:0] tag_zone;
  logic [   EPOCH_W-1:0] tag_epoch;
  logic                  tag_differs;
  logic                  first_running;
  logic                  reload_running;
  logic                  reload_cancelled;

  assign first_start = rst_n && req.start && !req.cancel && req.desc.global_iter == '0;
  assign tag_differs = !tag_valid || req.desc.zone_id != tag_zone || req.desc.epoch != tag_epoch;

  // Follow the tag of the running set and the fate of the pass that changed it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid        <= 1'b0;
      tag_zone         <= '0;
      tag_epoch        <= '0;
      first_running    <= 1'b0;
      reload_running   <= 1'b0;
      reload_cancelled <= 1'b0;
    end else begin
      if (first_start) begin
        tag_valid        <= 1'b1;
        tag_zone         <= req.desc.zone_id;
        tag_epoch        <= req.desc.epoch;
        first_running    <= 1'b1;
        reload_running   <= tag_differs;
        reload_cancelled <= 1'b0;
      end else if (req.cancel && first_running) begin
        first_running    <= 1'b0;
        reload_cancelled <= reload_running;
      end else if (rsp.done) begin
        first_running <= 1'b0;
      end
    end
  end

  // Reload causes
  det_reload_zone :
  cover property (@(posedge clk) first_start && tag_valid && req.desc.zone_id != tag_zone);
  det_reload_same_zone :
  cover property (@(posedge clk) first_start && tag_valid && req.desc.zone_id == tag_zone &&
                  req.desc.epoch != tag_epoch);

  // First pass of a set whose reloading pass was cancelled
  det_reload_cancelled :
  cover property (@(posedge clk) first_start && reload_cancelled && !tag_differs);

endmodule

bind dsg_det dsg_cover_det u_cover_det (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .rsp  (rsp)
);
