// Write path encoder and framer

module dsg_wr
  import dsg_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE,
    parameter type status_t = dsg_wr_status_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    chan_xing_rst_n,
    input  dsg_set_t                                set,
    input  logic                                    write_gate,
    input  logic                                    read_gate,
    input  logic                                    zone_busy,
    input  logic                                    srv_hold,
    output logic                                    wd_valid,
    output logic     [CFG.lanes-1:0]                wd_nrz,
    output logic     [CFG.lanes-1:0][PRECOMP_W-1:0] wd_precomp,
    output logic                                    idle,
    output logic                                    status_valid,
    output status_t                                 status,
    input  logic                                    host_clk,
    input  logic                                    host_rst_n,
    input  logic                                    host_xing_rst_n,
    input  logic                                    s_axis_tvalid,
    output logic                                    s_axis_tready,
    input  logic     [   AXIS_W-1:0]                s_axis_tdata,
    input  logic                                    s_axis_tlast
);

  localparam int unsigned FIFO_DEPTH = 32;

  logic            fifo_wr_valid;
  logic            fifo_wr_ready;
  logic            fifo_rd_valid;
  logic            fifo_rd_ready;
  logic [AXIS_W:0] fifo_rd_data;
  logic            host_in_sector;
  logic            host_discard;

  // Open the stream one clock after the crossing leaves reset
  // The flag is cleared by the crossing reset itself, so that tready reaches
  // no output from the reset input except through a register.
  logic            host_open;

  always_ff @(posedge host_clk or negedge host_xing_rst_n) begin
    if (!host_xing_rst_n) begin
      host_open <= 1'b0;
    end else begin
      host_open <= 1'b1;
    end
  end

  // Hold the stream while the crossing is in reset, then drop a cut sector
  assign s_axis_tready = host_open && (host_discard || fifo_wr_ready);
  assign fifo_wr_valid = s_axis_tvalid && host_open && !host_discard;

  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      host_in_sector <= 1'b0;
      host_discard   <= 1'b0;
    end else if (!host_open) begin
      if (host_in_sector) begin
        host_discard <= 1'b1;
      end
      host_in_sector <= 1'b0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      if (s_axis_tlast) begin
        host_in_sector <= 1'b0;
        host_discard   <= 1'b0;
      end else if (!host_discard) begin
        host_in_sector <= 1'b1;
      end
    end
  end

  // Cross the words into the channel domain
  dsg_cdc_fifo #(
      .WIDTH(AXIS_W + 1),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .wr_clk  (host_clk),
      .wr_rst_n(host_xing_rst_n),
      .wr_valid(fifo_wr_valid),
      .wr_ready(fifo_wr_ready),
      .wr_data ({s_axis_tlast, s_axis_tdata}),
      .rd_clk  (clk),
      .rd_rst_n(chan_xing_rst_n),
      .rd_valid(fifo_rd_valid),
      .rd_ready(fifo_rd_ready),
      .rd_data (fifo_rd_data)
  );

  // Scramble and encode
  logic              enc_start;
  logic              enc_abandon;
  logic              word_valid;
  logic              word_ready;
  logic [AXIS_W-1:0] word_data;
  logic              short_sector;
  logic              bad_last;

  dsg_wr_enc u_enc (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (enc_start),
      .abandon     (enc_abandon),
      .in_valid    (fifo_rd_valid),
      .in_ready    (fifo_rd_ready),
      .in_data     (fifo_rd_data),
      .word_valid  (word_valid),
      .word_ready  (word_ready),
      .word_data   (word_data),
      .short_sector(short_sector),
      .bad_last    (bad_last)
  );

  // Frame and drive the sector
  logic    frame_status_valid;
  status_t frame_status;

  dsg_wr_frame #(
      .CFG     (CFG),
      .status_t(status_t)
  ) u_frame (
      .clk         (clk),
      .rst_n       (rst_n),
      .set         (set),
      .write_gate  (write_gate),
      .read_gate   (read_gate),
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
      .idle        (idle),
      .status_valid(frame_status_valid),
      .status      (frame_status)
  );

  // Open the status crossing one clock after it leaves reset
  logic chan_open;

  always_ff @(posedge clk or negedge chan_xing_rst_n) begin
    if (!chan_xing_rst_n) begin
      chan_open <= 1'b0;
    end else begin
      chan_open <= 1'b1;
    end
  end

  // Hold a status until the crossing is open
  // The write path leaves reset a few clocks before the status crossing does, and a gate
  // refused in those clocks must still be reported.
  logic    status_held;
  status_t held_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_held <= 1'b0;
      held_status <= '0;
    end else if (!chan_open) begin
      if (frame_status_valid) begin
        status_held <= 1'b1;
        held_status <= frame_status;
      end
    end else begin
      status_held <= 1'b0;
    end
  end

  assign status_valid = chan_open && (frame_status_valid || status_held);
  assign status = status_held ? held_status : frame_status;

`ifndef SYNTHESIS
  // Check from the second clock of a reset, because a crossing reset that starts low from a
  // random start has no falling edge and clears the open flags only at its first clock
  stream_held_in_reset :
  assert property (@(posedge host_clk) !host_xing_rst_n |=> host_xing_rst_n || !s_axis_tready);

  // A sector cut by the crossing reset is discarded up to its TLAST
  cut_sector_discarded :
  assert property (@(posedge host_clk) disable iff (!host_rst_n)
    !host_open && host_in_sector |=> host_discard || !host_rst_n);

  status_held_in_reset :
  assert property (@(posedge clk) !chan_xing_rst_n |=> chan_xing_rst_n || !status_valid);

  one_status_held :
  assert property (@(posedge clk) disable iff (!rst_n) status_held |-> !frame_status_valid);
`endif

endmodule
