// Block-level cover points

module dsg_cover_top
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_BUILD
) (
    input logic          clk,
    input logic          rst_n,
    input logic          host_clk,
    input logic          host_rst_n,
    input logic          read_gate,
    input logic          write_gate,
    input logic          psel,
    input logic          m_axis_tvalid,
    input logic          m_axis_tready,
    input logic          m_axis_tlast,
    input logic          s_axis_tvalid,
    input logic          s_axis_tready,
    input logic          s_axis_tlast,
    input logic          chan_rst_n,
    input dsg_set_t      active_set,
    input logic          set_load,
    input logic          zone_busy,
    input logic          read_gate_sync,
    input logic          write_gate_sync,
    input logic          ta_active,
    input dsg_loop_ctl_t loop_ctl,
    input dsg_cap_req_t  cap_req,
    input dsg_cap_rsp_t  cap_rsp,
    input dsg_det_req_t  det_req,

    // Reader roles and fallback
    input dsg_corr_t [CFG.readers-1:0] rd_corr,
    input logic      [CFG.readers-1:0] ta_active_rd,
    input logic                        fallback_start,
    input logic                        fallback
);

  // Resets and traffic seen from the channel clock
  logic chan_rst_q;
  logic host_rst_chan_q;
  logic chan_alone;
  logic host_alone_chan;
  logic gate_q;
  logic chan_first;
  logic host_first_chan;

  always_ff @(posedge clk) begin
    chan_rst_q      <= rst_n;
    host_rst_chan_q <= host_rst_n;
    gate_q          <= read_gate || write_gate;
    if (!rst_n) begin
      chan_alone <= (chan_rst_q ? 1'b1 : chan_alone) && host_rst_n;
    end
    if (!host_rst_n) begin
      host_alone_chan <= (host_rst_chan_q ? 1'b1 : host_alone_chan) && rst_n;
    end
  end

  assign chan_first      = rst_n && !chan_rst_q && chan_alone && host_rst_n;
  assign host_first_chan = host_rst_n && !host_rst_chan_q && host_alone_chan && rst_n;

  // Resets and traffic seen from the host clock
  logic chan_rst_host_q;
  logic host_rst_q;
  logic chan_alone_host;
  logic host_alone;
  logic read_open;
  logic write_open;
  logic chan_first_host;
  logic host_first;

  always_ff @(posedge host_clk) begin
    chan_rst_host_q <= rst_n;
    host_rst_q      <= host_rst_n;
    if (!rst_n) begin
      chan_alone_host <= (chan_rst_host_q ? 1'b1 : chan_alone_host) && host_rst_n;
    end
    if (!host_rst_n) begin
      host_alone <= (host_rst_q ? 1'b1 : host_alone) && rst_n;
    end
    if (!host_rst_n) begin
      read_open  <= 1'b0;
      write_open <= 1'b0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        read_open <= !m_axis_tlast;
      end
      if (s_axis_tvalid && s_axis_tready) begin
        write_open <= !s_axis_tlast;
      end
    end
  end

  assign chan_first_host = rst_n && !chan_rst_host_q && chan_alone_host && host_rst_n;
  assign host_first      = host_rst_n && !host_rst_q && host_alone && rst_n;

  // Each reset alone in mid-traffic of each domain
  chan_reset_gate :
  cover property (@(posedge clk) !rst_n && chan_rst_q && host_rst_n && gate_q);
  chan_reset_stream :
  cover property (@(posedge host_clk) !rst_n && chan_rst_host_q && host_rst_n &&
                  (read_open || write_open));
  host_reset_gate :
  cover property (@(posedge clk) !host_rst_n && host_rst_chan_q && rst_n && gate_q);
  host_reset_stream :
  cover property (@(posedge host_clk) !host_rst_n && host_rst_q && rst_n &&
                  (read_open || write_open));

  // First access after each reset
  chan_first_apb :
  cover property (@(posedge host_clk) chan_first_host && psel);
  chan_first_write_beat :
  cover property (@(posedge host_clk) chan_first_host && s_axis_tvalid);
  chan_first_read_gate :
  cover property (@(posedge clk) chan_first && read_gate);
  chan_first_write_gate :
  cover property (@(posedge clk) chan_first && write_gate);
  host_first_apb :
  cover property (@(posedge host_clk) host_first && psel);
  host_first_write_beat :
  cover property (@(posedge host_clk) host_first && s_axis_tvalid);
  host_first_read_gate :
  cover property (@(posedge clk) host_first_chan && read_gate);
  host_first_write_gate :
  cover property (@(posedge clk) host_first_chan && write_gate);

  // Zones of consecutive gates
  logic                  read_gate_q;
  logic                  write_gate_q;
  logic                  read_taken;
  logic                  write_taken;
  logic                  last_read_valid;
  logic                  last_write_valid;
  logic [ZONE_IDX_W-1:0] last_read_zone;
  logic [ZONE_IDX_W-1:0] last_write_zone;

  assign read_taken  = read_gate_sync && !read_gate_q && active_set.valid && !zone_busy;
  assign write_taken = write_gate_sync && !write_gate_q && active_set.valid && !zone_busy;

  always_ff @(posedge clk or negedge chan_rst_n) begin
    if (!chan_rst_n) begin
      read_gate_q      <= 1'b1;
      write_gate_q     <= 1'b1;
      last_read_valid  <= 1'b0;
      last_write_valid <= 1'b0;
      last_read_zone   <= '0;
      last_write_zone  <= '0;
    end else begin
      read_gate_q  <= read_gate_sync;
      write_gate_q <= write_gate_sync;
      if (read_taken) begin
        last_read_valid <= 1'b1;
        last_read_zone  <= active_set.zone_id;
      end
      if (write_taken) begin
        last_write_valid <= 1'b1;
        last_write_zone  <= active_set.zone_id;
      end
    end
  end

  zone_swap_reads :
  cover property (@(posedge clk) chan_rst_n && read_taken && last_read_valid &&
                  active_set.zone_id != last_read_zone);
  zone_swap_writes :
  cover property (@(posedge clk) chan_rst_n && write_taken && last_write_valid &&
                  active_set.zone_id != last_write_zone);

  // Asperity before lock, between lock and the data field, and in the data field
  logic asperity_marks;

  always_ff @(posedge clk or negedge chan_rst_n) begin
    if (!chan_rst_n) begin
      asperity_marks <= 1'b0;
    end else if (!loop_ctl.gate) begin
      asperity_marks <= 1'b0;
    end else if (ta_active && loop_ctl.locked && !loop_ctl.data_field) begin
      asperity_marks <= 1'b1;
    end
  end

  asperity_preamble :
  cover property (@(posedge clk) chan_rst_n && ta_active && loop_ctl.gate && !loop_ctl.locked);
  asperity_sm1 :
  cover property (@(posedge clk) chan_rst_n && asperity_marks && cap_req.beat && cap_req.first &&
                  cap_req.sm2_framed);
  asperity_data :
  cover property (@(posedge clk) chan_rst_n && ta_active && loop_ctl.data_field);

  // Detector reload for a set whose first sector never reached the detector
  logic             open_pending;
  logic             load_pending;
  logic             first_valid;
  logic [SEQ_W-1:0] next_seq;
  logic [SEQ_W-1:0] first_seq;
  logic             marked_pass;

  assign marked_pass = det_req.start && !det_req.cancel && det_req.desc.global_iter == '0 &&
      det_req.desc.reload;

  always_ff @(posedge clk or negedge chan_rst_n) begin
    if (!chan_rst_n) begin
      open_pending <= 1'b0;
      load_pending <= 1'b0;
      first_valid  <= 1'b0;
      next_seq     <= '0;
      first_seq    <= '0;
    end else begin
      open_pending <= cap_req.open;
      if (set_load) begin
        load_pending <= 1'b1;
        first_valid  <= 1'b0;
      end
      if (open_pending && cap_rsp.accept) begin
        next_seq <= next_seq + 1'b1;
        if (load_pending) begin
          load_pending <= 1'b0;
          first_valid  <= 1'b1;
          first_seq    <= next_seq;
        end
      end
    end
  end

  det_reload_unreached :
  cover property (@(posedge clk) chan_rst_n && marked_pass && first_valid &&
                  det_req.desc.seq != first_seq);

  // Reads of both modes, fallback causes, delays, primary swaps and secondary asperities
  if (CFG.readers > 1) begin : g_readers
    logic primary;
    logic second;
    logic two_start;
    logic last_valid;
    logic last_primary;

    assign primary   = active_set.zone.primary;
    assign second    = !active_set.zone.primary;
    assign two_start = loop_ctl.start && active_set.zone.two_reader;

    // Remember the primary of the last two-reader start
    always_ff @(posedge clk or negedge chan_rst_n) begin
      if (!chan_rst_n) begin
        last_valid   <= 1'b0;
        last_primary <= 1'b0;
      end else if (two_start) begin
        last_valid   <= 1'b1;
        last_primary <= primary;
      end
    end

    one_reader_start :
    cover property (@(posedge clk) chan_rst_n && loop_ctl.start && !active_set.zone.two_reader);
    one_reader_start_reader1 :
    cover property (@(posedge clk) chan_rst_n && loop_ctl.start &&
                    !active_set.zone.two_reader && primary);
    two_reader_start :
    cover property (@(posedge clk) chan_rst_n && two_start && !fallback_start);
    fallback_no_tone :
    cover property (@(posedge clk) chan_rst_n && fallback_start && !rd_corr[second].tone);
    fallback_asperity_with_tone :
    cover property (@(posedge clk) chan_rst_n && fallback_start && rd_corr[second].tone &&
                    ta_active_rd[second]);
    fallback_asperity_before_start :
    cover property (@(posedge clk) chan_rst_n && fallback_start && rd_corr[second].tone &&
                    !ta_active_rd[second]);
    two_reader_delay_0 :
    cover property (@(posedge clk) chan_rst_n && two_start && !fallback_start &&
                    active_set.zone.rd_delay == '0);
    two_reader_delay_15 :
    cover property (@(posedge clk) chan_rst_n && two_start && !fallback_start &&
                    active_set.zone.rd_delay == RD_DELAY_W'(15));
    two_reader_primary_swap :
    cover property (@(posedge clk) chan_rst_n && two_start && last_valid &&
                    primary != last_primary);
    asperity_secondary_alone :
    cover property (@(posedge clk) chan_rst_n && loop_ctl.gate && active_set.zone.two_reader &&
                    !fallback && ta_active_rd[second] && !ta_active_rd[primary]);
    asperity_both_readers :
    cover property (@(posedge clk) chan_rst_n && loop_ctl.gate && active_set.zone.two_reader &&
                    !fallback && ta_active_rd[second] && ta_active_rd[primary]);
  end

endmodule

bind dsg_top dsg_cover_top #(
    .CFG(CFG)
) u_cover_top (
    .clk            (clk),
    .rst_n          (rst_n),
    .host_clk       (host_clk),
    .host_rst_n     (host_rst_n),
    .read_gate      (read_gate),
    .write_gate     (write_gate),
    .psel           (psel),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tlast   (m_axis_tlast),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tlast   (s_axis_tlast),
    .chan_rst_n     (chan_rst_n),
    .active_set     (active_set),
    .set_load       (set_load),
    .zone_busy      (zone_busy),
    .read_gate_sync (read_gate_sync),
    .write_gate_sync(write_gate_sync),
    .ta_active      (u_front.ta_active),
    .loop_ctl       (u_front.loop_ctl),
    .cap_req        (cap_req),
    .cap_rsp        (cap_rsp),
    .det_req        (det_req),
    .rd_corr        (u_front.u_rd_ctl.corr),
    .ta_active_rd   (u_front.u_rd_ctl.ta_active_rd),
    .fallback_start (u_front.u_rd_ctl.fallback_start),
    .fallback       (u_front.u_rd_ctl.fallback)
);
