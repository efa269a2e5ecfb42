// Proof harness for the idle outputs of the read and write sequencers

module chan_idle_formal
  import dsg_pkg::*;
(
    input logic                                          clk,
    input logic                                          reset_in,
    input logic                                          commit_valid,
    input dsg_set_t                                      commit_set,
    input logic                                          active_busy,
    input logic                                          read_gate_sync,
    input logic                                          write_gate_sync,
    input logic                                          srv_gate,
    input dsg_corr_t                                     corr,
    input dsg_rd_info_t                                  rd_info,
    input logic                                          fallback,
    input logic                                          eq_valid,
    input logic         [DSG_SMALL.lanes-1:0][ EQ_W-1:0] eq_sample,
    input logic         [DSG_SMALL.lanes-1:0][ EQ_W-1:0] eq_level,
    input logic         [DSG_SMALL.lanes-1:0][ERR_W-1:0] eq_err,
    input logic         [DSG_SMALL.lanes-1:0]            eq_erasure,
    input logic                                          answer_accept,
    input logic                                          alloc_ok,
    input logic                                          word_valid,
    input logic         [         AXIS_W-1:0]            word_data,
    input logic                                          short_sector,
    input logic                                          bad_last
);

  localparam dsg_cfg_t CFG = DSG_SMALL;

  // Hold reset in the first clock, leave it free afterwards
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started && !reset_in;

  // Copies of the sequencers' gate registers, one clock after the free
  // synchronized gates and set by the reset as those registers are
  logic read_gate = 1'b1;
  logic write_gate = 1'b1;

  always_ff @(posedge clk) begin
    read_gate  <= !rst_n || read_gate_sync;
    write_gate <= !rst_n || write_gate_sync;
  end

  // Channel-side register file, idle when both sequencers are
  dsg_set_t                  set;
  logic                      set_load;
  logic                      zone_busy;
  logic                      active_send;
  logic                      active_valid;
  logic     [ZONE_IDX_W-1:0] active_zone;
  logic     [   EPOCH_W-1:0] active_epoch;
  logic                      read_idle;
  logic                      write_idle;

  // Servo hold as the servo unit drives it, rising only after a clock in
  // which both sequencers were idle
  logic                      srv_hold = 1'b0;

  always_ff @(posedge clk) begin
    srv_hold <= rst_n && srv_gate && (srv_hold || (read_idle && write_idle));
  end

  dsg_regs_chan u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .chan_idle   (read_idle & write_idle),
      .commit_valid(commit_valid),
      .commit_set  (commit_set),
      .set         (set),
      .set_load    (set_load),
      .zone_busy   (zone_busy),
      .active_send (active_send),
      .active_busy (active_busy),
      .active_valid(active_valid),
      .active_zone (active_zone),
      .active_epoch(active_epoch)
  );

  // Read sequencer
  dsg_loop_ctl_t                           loop_ctl;
  logic          [CFG.lanes-1:0]           ref_valid;
  logic          [CFG.lanes-1:0][EQ_W-1:0] ref_level;
  logic                                    ref_preamble;
  dsg_cap_req_t                            cap_req;
  logic          [CFG.lanes-1:0][  EQ_W:0] cap_sample;
  dsg_cap_rsp_t                            cap_rsp;

  dsg_acq #(
      .CFG(CFG)
  ) u_acq (
      .clk         (clk),
      .rst_n       (rst_n),
      .set         (set),
      .read_gate   (read_gate_sync),
      .write_gate  (write_gate_sync),
      .zone_busy   (zone_busy),
      .srv_hold    (srv_hold),
      .corr        (corr),
      .rd_info     (rd_info),
      .fallback    (fallback),
      .eq_valid    (eq_valid),
      .eq_sample   (eq_sample),
      .eq_level    (eq_level),
      .eq_err      (eq_err),
      .eq_erasure  (eq_erasure),
      .loop_ctl    (loop_ctl),
      .ref_valid   (ref_valid),
      .ref_level   (ref_level),
      .ref_preamble(ref_preamble),
      .cap_req     (cap_req),
      .cap_sample  (cap_sample),
      .cap_rsp     (cap_rsp),
      .idle        (read_idle)
  );

  // Buffer answer: accept or refuse in the clock after each open
  logic open_q;
  logic first_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      first_q <= 1'b0;
    end else begin
      open_q  <= cap_req.open;
      first_q <= cap_req.first;
    end
  end

  always_comb begin
    cap_rsp            = '0;
    cap_rsp.accept     = open_q && answer_accept;
    cap_rsp.refuse     = open_q && !answer_accept;
    cap_rsp.alloc_ok   = first_q && alloc_ok;
    cap_rsp.alloc_fail = first_q && !alloc_ok;
  end

  // Write sequencer
  logic                                          enc_start;
  logic                                          enc_abandon;
  logic                                          word_ready;
  logic                                          wd_valid;
  logic           [CFG.lanes-1:0]                wd_nrz;
  logic           [CFG.lanes-1:0][PRECOMP_W-1:0] wd_precomp;
  logic                                          status_valid;
  dsg_wr_status_t                                status;

  dsg_wr_frame #(
      .CFG(CFG)
  ) u_frame (
      .clk         (clk),
      .rst_n       (rst_n),
      .set         (set),
      .write_gate  (write_gate_sync),
      .read_gate   (read_gate_sync),
      .zone_busy   (zone_busy),
      .srv_hold    (srv_hold),
      .enc_start   (enc_start),
      .enc_abandon (enc_abandon),
      .word_valid  (word_valid),
      .word_ready  (word_ready),
      .word_data   (word_data),
      .short_sector(short_sector),
      .bad_last    (bad_last),
      .wd_valid    (wd_valid),
      .wd_nrz      (wd_nrz),
      .wd_precomp  (wd_precomp),
      .idle        (write_idle),
      .status_valid(status_valid),
      .status      (status)
  );

  // Sectors in progress as seen at the ports
  logic read_live;
  logic write_live;
  logic write_idle_q;
  logic write_idle_q2;
  logic run_q;
  logic run_q2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_live     <= 1'b0;
      write_live    <= 1'b0;
      write_idle_q  <= 1'b0;
      write_idle_q2 <= 1'b0;
      run_q         <= 1'b0;
      run_q2        <= 1'b0;
    end else begin
      if (cap_rsp.accept) begin
        read_live <= 1'b1;
      end else if (cap_req.close || cap_req.last) begin
        read_live <= 1'b0;
      end
      if (enc_start) begin
        write_live <= 1'b1;
      end else if (status_valid) begin
        write_live <= 1'b0;
      end
      write_idle_q  <= write_idle;
      write_idle_q2 <= write_idle_q;
      run_q         <= 1'b1;
      run_q2        <= run_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      // Read side: no gate, loop run, mid-sector beat or open sector while idle
      if (read_idle) begin
        assert (!read_gate);
        assert (!loop_ctl.gate);
        assert (!cap_req.beat || cap_req.last);
        assert (!read_live || cap_req.close || cap_req.last);
      end

      // Write side: no gate or open sector while idle, and no valid bits in
      // the two clocks after an idle clock
      if (write_idle) begin
        assert (!write_gate);
        assert (!write_live || status_valid);
      end
      if (run_q && write_idle_q) begin
        assert (!wd_valid);
      end
      if (run_q2 && write_idle_q2) begin
        assert (!wd_valid);
      end
    end
  end

  // Zone set seen by both sequencers stays fixed while a sector is open
  logic     read_open;
  logic     write_open;
  logic     sector_q = 1'b0;
  dsg_set_t set_q;

  assign read_open  = read_gate || (read_live && !cap_req.close && !cap_req.last);
  assign write_open = write_gate || (write_live && !status_valid);

  always_ff @(posedge clk) begin
    sector_q <= rst_n && (read_open || write_open);
    set_q <= set;
  end

  always_comb begin
    if (rst_n && sector_q) begin
      assert (set == set_q);
    end
  end

  // Tie the open sectors to the sequencer states for the induction
  always_comb begin
    if (rst_n && read_live) begin
      assert (loop_ctl.gate || cap_req.close || cap_req.last);
    end
    // Compare the frame state by its code, because the proof front end does not
    // resolve enum names through a hierarchy. WR_SECTOR is the second enumerator.
    if (rst_n && write_live) begin
      assert (u_frame.state == 2'd1 || status_valid);
    end
  end

endmodule
