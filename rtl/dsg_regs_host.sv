// Register file, host side

// Assertions are disabled by the resets, which lint reads as a synchronous use
// verilator lint_off SYNCASYNCNET
module dsg_regs_host
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
#(
    parameter dsg_cfg_t CFG = DSG_LARGE,
    parameter type set_t = dsg_pkg::dsg_set_t,
    parameter type status_t = dsg_pkg::dsg_status_t,
    parameter type wr_status_t = dsg_pkg::dsg_wr_status_t,
    parameter type srv_res_t = dsg_srv_pkg::dsg_srv_result_t
) (
    input  logic                          host_clk,
    input  logic                          host_rst_n,
    input  logic                          host_chan_reset,
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  logic         [APB_ADDR_W-1:0] paddr,
    input  logic         [          31:0] pwdata,
    input  logic         [           3:0] pstrb,
    output logic                          pready,
    output logic         [          31:0] prdata,
    output logic                          pslverr,
    output logic                          irq,
    input  logic                          stat_valid,
    input  status_t                       stat,
    input  dsg_rd_info_t                  stat_rd_info,
    output logic                          commit_send,
    output set_t                          commit_set,
    input  logic                          commit_busy,
    input  logic                          active_update,
    input  logic                          active_valid,
    input  logic         [ZONE_IDX_W-1:0] active_zone,
    input  logic         [   EPOCH_W-1:0] active_epoch,
    input  logic                          overrun_event,
    input  logic                          wr_event,
    input  wr_status_t                    wr_status,
    input  logic                          srv_event,
    input  srv_res_t                      srv_data,
    output logic                          srv_valid,
    output srv_res_t                      srv_result
);
  // verilator lint_on SYNCASYNCNET

  // Register addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_ZONE_SEL = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ZONE_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_SM1 = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_SM2 = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_SM_LEN = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_INT_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_INT_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_LAST_STATUS = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_RECORD_COUNT = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERROR_COUNT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_OVERRUN_COUNT = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_WR_STATUS = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_WR_COUNT = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_READERS = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LAST_READERS = 12'h060;

  localparam logic [31:0] ID_VALUE = 32'h4453_4701;
  localparam int unsigned SM_LEN_W = 6;
  localparam logic [SM_LEN_W-1:0] SM_LEN_MIN = 6'd16;
  localparam logic [SM_LEN_W-1:0] SM_LEN_MID = 6'd24;
  localparam logic [SM_LEN_W-1:0] SM_LEN_MAX = 6'd32;
  localparam int unsigned INT_W = 9;
  localparam int unsigned WORD_IDX_W = $clog2(ZONE_WORDS);
  localparam int unsigned TABLE_DEPTH = ZONES * ZONE_WORDS;
  localparam int unsigned TABLE_ADDR_W = $clog2(TABLE_DEPTH);
  localparam int unsigned EXT_IDX_W = $clog2(ZONE_EXT_WORDS);
  localparam int unsigned EXT_ADDR_W = ZONE_IDX_W + EXT_IDX_W;
  localparam int unsigned RD_INFO_W = $bits(dsg_rd_info_t);

  // Interrupt bits
  localparam int unsigned INT_RECORD = 0;
  localparam int unsigned INT_RECORD_ERROR = 1;
  localparam int unsigned INT_OVERRUN = 2;
  localparam int unsigned INT_WR_DONE = 3;
  localparam int unsigned INT_WR_ERROR = 4;
  localparam int unsigned INT_COMMIT = 5;
  localparam int unsigned INT_CHAN_RESET = 6;
  localparam int unsigned INT_SRV_RESULT = 7;
  localparam int unsigned INT_SRV_ERROR = 8;

  // Build identification from the configuration
  localparam logic [31:0] BUILD_VALUE = {
    10'd0,
    5'(CFG.results),
    3'(CFG.slots),
    5'(CFG.engines),
    CFG.lms == LMS_SIGN_SIGN,
    4'(CFG.taps),
    4'(CFG.lanes)
  };

  // Defined bits of each zone table word
  function automatic logic [31:0] word_mask(input logic [WORD_IDX_W-1:0] word);
    case (word)
      4'd0: return 32'hFF3F_FFFF;
      4'd1: return 32'hFFFF_FFFF;
      4'd2: return 32'hFFFF_FFFF;
      4'd3: return 32'hFFF7_3FFF;
      4'd4, 4'd5, 4'd6: return 32'h3FFF_FFFF;
      4'd7: return 32'hFFFF_FFFF;
      4'd13, 4'd14: return 32'h7F7F_7F7F;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // Place one table word into the zone set
  function automatic dsg_zone_t apply_word(input dsg_zone_t zone, input logic [WORD_IDX_W-1:0] word,
                                           input logic [31:0] data);
    dsg_zone_t next;
    next = zone;
    case (word)
      4'd0: begin
        next.target_g0   = data[5:0];
        next.ta_retrip   = data[7:6];
        next.target_g1   = data[13:8];
        next.ta_gap_step = data[15:14];
        next.target_g2   = data[21:16];
        next.ta_release  = data[31:24];
      end
      4'd1: begin
        next.preamble_len = data[9:0];
        next.ta_hold = data[15:10];
        next.gap_len = data[26:16];
        next.tone_hyst = data[31:27];
      end
      4'd2: begin
        next.sync_tol = data[3:0];
        next.det_mu_coef = data[7:4];
        next.det_mu_level = data[11:8];
        next.det_mu_var = data[15:12];
        next.lock_timeout = data[25:16];
        next.sync_window = data[31:26];
      end
      4'd3: begin
        next.iter_local = data[3:0];
        next.det_llr_scale = data[7:4];
        next.iter_global = data[11:8];
        next.det_np_enable = data[12];
        next.det_level_adapt = data[13];
        next.ldpc_offset = data[18:16];
        next.det_var_init = data[31:20];
      end
      4'd4: begin
        next.tap_init[0] = data[9:0];
        next.tap_init[1] = data[19:10];
        next.tap_init[2] = data[29:20];
      end
      4'd5: begin
        next.tap_init[3] = data[9:0];
        next.tap_init[4] = data[19:10];
        next.tap_init[5] = data[29:20];
      end
      4'd6: begin
        next.tap_init[6] = data[9:0];
        next.tap_init[7] = data[19:10];
        next.tap_init[8] = data[29:20];
      end
      4'd7: begin
        next.tap_init[9] = data[9:0];
        next.tone_miss = data[15:10];
        next.eq_mu_acq = data[19:16];
        next.eq_mu_trk = data[23:20];
        next.eq_leak = data[27:24];
        next.sync_margin = data[31:28];
      end
      4'd8: begin
        next.eq_gear = data[15:0];
        next.eq_err_thresh = data[23:16];
        next.eq_err_limit = data[31:24];
      end
      4'd9: begin
        next.gain_init = data[7:0];
        next.agc_acq   = data[11:8];
        next.agc_trk   = data[15:12];
        next.agc_gear  = data[31:16];
      end
      4'd10: begin
        next.tim_kp_acq = data[3:0];
        next.tim_kp_trk = data[7:4];
        next.tim_ki_acq = data[11:8];
        next.tim_ki_trk = data[15:12];
        next.tim_gear   = data[31:16];
      end
      4'd11: begin
        next.tim_freq = data[15:0];
        next.dfe_acq  = data[19:16];
        next.dfe_trk  = data[23:20];
        next.asym_a   = data[31:24];
      end
      4'd12: begin
        next.ta_level = data[7:0];
        next.ta_clip_count = data[15:8];
        next.pole_code = data[19:16];
        next.pole_ta = data[23:20];
        next.tone_window = data[31:24];
      end
      4'd13: begin
        next.det_level[0] = data[6:0];
        next.det_level[1] = data[14:8];
        next.det_level[2] = data[22:16];
        next.det_level[3] = data[30:24];
      end
      4'd14: begin
        next.det_level[4] = data[6:0];
        next.det_level[5] = data[14:8];
        next.det_level[6] = data[22:16];
        next.det_level[7] = data[30:24];
      end
      default: begin
        for (int k = 0; k < 8; k++) begin
          next.precomp[k] = data[4*k+:PRECOMP_W];
        end
      end
    endcase
    return next;
  endfunction

  // Merge written bytes into an old value
  function automatic logic [31:0] merge_bytes(input logic [31:0] old, input logic [31:0] data,
                                              input logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  // Mark lengths that the write path frames in whole clocks
  function automatic logic sm_len_allowed(input logic [SM_LEN_W-1:0] value);
    return (value == SM_LEN_MIN) || (value == SM_LEN_MID) || (value == SM_LEN_MAX);
  endfunction

  // APB access states
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT,
    APB_RAM,
    APB_RESP
  } apb_state_e;

  // Commit states
  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_COPY,
    COMMIT_SEND,
    COMMIT_ACK
  } commit_state_e;

  apb_state_e                       apb_state;
  commit_state_e                    commit_state;

  // Software registers
  logic          [             2:0] ctrl;
  logic          [  ZONE_IDX_W-1:0] zone_sel;
  logic          [            31:0] sm1;
  logic          [            31:0] sm2;
  logic          [    SM_LEN_W-1:0] sm_len;
  logic          [       INT_W-1:0] int_status;
  logic          [       INT_W-1:0] int_enable;
  status_t                          last_status;
  logic          [            31:0] record_count;
  logic          [            31:0] error_count;
  logic          [            31:0] overrun_count;
  wr_status_t                       wr_status_q;
  logic          [            31:0] wr_count;
  dsg_rd_info_t                     last_readers;

  // Active set as reported by the channel
  logic                             active_valid_q;
  logic          [  ZONE_IDX_W-1:0] active_zone_q;
  logic          [     EPOCH_W-1:0] active_epoch_q;

  // Commit tracking
  logic                             commit_made;
  logic                             commit_open;
  logic                             resend_pending;
  logic          [     EPOCH_W-1:0] epoch_count;
  logic                             chan_reset_q;
  logic                             chan_reset_rise;

  // Copy engine
  logic                             copy_active;
  logic          [  WORD_IDX_W-1:0] copy_word;
  logic                             copy_data_valid;
  logic          [  WORD_IDX_W-1:0] copy_data_word;
  logic                             copy_read;
  logic                             commit_start;
  logic                             commit_done;

  // Table port
  logic                             table_en;
  logic                             table_we;
  logic          [TABLE_ADDR_W-1:0] table_addr;
  logic          [            31:0] table_wdata;
  logic          [            31:0] table_rdata;
  logic                             ext_en;
  logic                             ext_we;
  logic          [  EXT_ADDR_W-1:0] ext_addr;
  logic          [            31:0] ext_rdata;
  dsg_zone_t                        zone_copied;

  // Decode of the current APB address
  logic                             access;
  logic                             is_table;
  logic                             is_ext;
  logic                             is_zone;
  logic          [  ZONE_IDX_W-1:0] addr_zone;
  logic                             is_zone_sel;
  logic                             mapped;
  logic                             refused;
  logic                             table_blocked;
  logic          [  ZONE_IDX_W-1:0] copy_zone_next;
  logic                             apb_table_fetch;
  logic                             apb_table_write;
  logic                             apb_done;
  logic                             reg_write;
  logic          [            31:0] reg_rdata;
  logic                             sel_started;
  logic                             sel_now;
  logic          [  ZONE_IDX_W-1:0] zone_sel_written;

  // Servo registers
  logic                             srv_mapped;
  logic                             srv_refused;
  logic          [            31:0] srv_rdata;
  dsg_srv_fmt_t                     srv_fmt;
  logic          [  SRV_STEP_W-1:0] srv_step;

  assign access = psel & penable;
  assign is_table = paddr[APB_ADDR_W-1] & (paddr[1:0] == 2'b00);
  assign is_ext = (paddr[APB_ADDR_W-1-:2] == 2'b01) & (paddr[1:0] == 2'b00);
  assign is_zone = is_table | is_ext;
  assign addr_zone = is_ext ? paddr[2+EXT_IDX_W+:ZONE_IDX_W] : paddr[2+WORD_IDX_W+:ZONE_IDX_W];
  assign is_zone_sel = paddr == ADDR_ZONE_SEL;
  assign copy_zone_next = sel_now ? zone_sel_written : zone_sel;
  assign table_blocked = pwrite & is_zone &
      ((copy_active & (addr_zone == commit_set.zone_id)) |
       (commit_start & (addr_zone == copy_zone_next)));

  // Decode the register map
  always_comb begin
    mapped = 1'b1;
    reg_rdata = '0;
    case (paddr)
      ADDR_ID: reg_rdata = ID_VALUE;
      ADDR_BUILD: reg_rdata = BUILD_VALUE;
      ADDR_CTRL: reg_rdata[2:0] = ctrl;
      ADDR_ZONE_SEL: reg_rdata[ZONE_IDX_W-1:0] = zone_sel;
      ADDR_ZONE_STATUS: begin
        reg_rdata[ZONE_IDX_W-1:0] = active_zone_q;
        reg_rdata[8] = active_valid_q;
        reg_rdata[9] = commit_open;
        reg_rdata[15:12] = active_epoch_q;
      end
      ADDR_SM1: reg_rdata = sm1;
      ADDR_SM2: reg_rdata = sm2;
      ADDR_SM_LEN: reg_rdata[SM_LEN_W-1:0] = sm_len;
      ADDR_INT_STATUS: reg_rdata[INT_W-1:0] = int_status;
      ADDR_INT_ENABLE: reg_rdata[INT_W-1:0] = int_enable;
      ADDR_LAST_STATUS: reg_rdata = last_status;
      ADDR_RECORD_COUNT: reg_rdata = record_count;
      ADDR_ERROR_COUNT: reg_rdata = error_count;
      ADDR_OVERRUN_COUNT: reg_rdata = overrun_count;
      ADDR_WR_STATUS: reg_rdata[$bits(wr_status_t)-1:0] = wr_status_q;
      ADDR_WR_COUNT: reg_rdata = wr_count;
      ADDR_READERS: reg_rdata[1:0] = 2'(CFG.readers);
      ADDR_LAST_READERS: reg_rdata[RD_INFO_W-1:0] = last_readers;
      default: begin
        mapped = is_zone | srv_mapped;
        reg_rdata = srv_rdata;
      end
    endcase
  end

  // Refuse a mark length that the write path cannot frame, and a servo field out of range
  assign refused = pwrite & (((paddr == ADDR_SM_LEN) & pstrb[0] & ~sm_len_allowed(
      pwdata[SM_LEN_W-1:0]
  )) | srv_refused);

  // Table requests from the APB side
  assign apb_table_fetch = psel & is_zone & ~table_blocked &
      ((apb_state == APB_IDLE) | ((apb_state == APB_WAIT) & access));
  assign apb_table_write = (apb_state == APB_RAM) & pwrite;

  // Commit requests from a ZONE_SEL write
  assign sel_now = (apb_state == APB_WAIT) & access & pwrite & is_zone_sel & ~sel_started;
  assign zone_sel_written = pstrb[0] ? pwdata[ZONE_IDX_W-1:0] : zone_sel;

  // A table write between its fetch and its store holds the start of a copy
  assign commit_start = (commit_state == COMMIT_IDLE) & ~host_chan_reset &
      ~((apb_state == APB_RAM) & pwrite) &
      (sel_now | (resend_pending & ~(psel & pwrite & is_zone_sel)));
  assign commit_done = (commit_state == COMMIT_ACK) & ~commit_busy;

  // Step through an APB access
  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      apb_state   <= APB_IDLE;
      pslverr     <= 1'b0;
      prdata      <= '0;
      sel_started <= 1'b0;
    end else begin
      case (apb_state)
        APB_IDLE: begin
          if (psel) begin
            pslverr <= ~mapped | refused;
            prdata  <= pwrite ? '0 : reg_rdata;
            if (is_zone) begin
              apb_state <= table_blocked ? APB_WAIT : APB_RAM;
            end else if (pwrite & is_zone_sel) begin
              apb_state <= APB_WAIT;
            end else begin
              apb_state <= APB_RESP;
            end
          end
        end
        APB_WAIT: begin
          if (is_zone) begin
            if (!table_blocked) begin
              apb_state <= APB_RAM;
            end
          end else if (host_chan_reset & ~sel_started) begin
            apb_state <= APB_RESP;
          end else if (sel_started & commit_done) begin
            apb_state   <= APB_RESP;
            sel_started <= 1'b0;
          end else if (sel_now & commit_start) begin
            sel_started <= 1'b1;
          end
        end
        APB_RAM: begin
          prdata    <= pwrite ? '0 : (is_ext ? ext_rdata : table_rdata);
          apb_state <= APB_RESP;
        end
        default: begin
          prdata    <= '0;
          pslverr   <= 1'b0;
          apb_state <= APB_IDLE;
        end
      endcase
    end
  end

  assign pready = apb_state == APB_RESP;
  assign apb_done = access & pready;
  assign reg_write = apb_done & pwrite & ~is_zone;

  // Share the table port, APB first
  assign copy_read = copy_active & ~apb_table_fetch & ~apb_table_write;

  always_comb begin
    table_en = 1'b0;
    table_we = 1'b0;
    table_addr = {commit_set.zone_id, copy_word};
    table_wdata = (merge_bytes(table_rdata, pwdata, pstrb)) & word_mask(paddr[2+:WORD_IDX_W]);
    ext_en = 1'b0;
    ext_we = 1'b0;
    ext_addr = {commit_set.zone_id, copy_word[EXT_IDX_W-1:0]};
    if ((apb_table_fetch | apb_table_write) & is_table) begin
      table_en   = 1'b1;
      table_we   = apb_table_write;
      table_addr = paddr[2+:TABLE_ADDR_W];
    end else if ((apb_table_fetch | apb_table_write) & is_ext) begin
      ext_en   = 1'b1;
      ext_we   = apb_table_write;
      ext_addr = paddr[2+:EXT_ADDR_W];
    end else if (copy_read) begin
      table_en = 1'b1;
      ext_en   = copy_word < WORD_IDX_W'(ZONE_EXT_WORDS);
    end
  end

  dsg_ram_1rw #(
      .WIDTH(32),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk  (host_clk),
      .rst_n(host_rst_n),
      .en   (table_en),
      .we   (table_we),
      .addr (table_addr),
      .wdata(table_wdata),
      .rdata(table_rdata)
  );

  // Two-reader words, read by the copy alongside words 0 to 7
  dsg_regs_ext #(
      .CFG(CFG)
  ) u_ext (
      .host_clk  (host_clk),
      .host_rst_n(host_rst_n),
      .en        (ext_en),
      .we        (ext_we),
      .addr      (ext_addr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .rdata     (ext_rdata),
      .copy_take (copy_data_word < WORD_IDX_W'(ZONE_EXT_WORDS)),
      .copy_word (copy_data_word[EXT_IDX_W-1:0]),
      .zone_in   (apply_word(commit_set.zone, copy_data_word, table_rdata)),
      .zone_out  (zone_copied)
  );

  // Copy the selected entry and hand it across
  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      commit_state    <= COMMIT_IDLE;
      copy_active     <= 1'b0;
      copy_word       <= '0;
      copy_data_valid <= 1'b0;
      copy_data_word  <= '0;
      epoch_count     <= '0;
      commit_set      <= '0;
    end else begin
      copy_data_valid <= copy_read;
      copy_data_word  <= copy_word;
      if (copy_read) begin
        copy_word <= copy_word + 1'b1;
        if (copy_word == WORD_IDX_W'(ZONE_WORDS - 1)) begin
          copy_active <= 1'b0;
        end
      end
      if (copy_data_valid) begin
        commit_set.zone <= zone_copied;
      end
      case (commit_state)
        COMMIT_IDLE: begin
          if (commit_start) begin
            commit_state               <= COMMIT_COPY;
            copy_active                <= 1'b1;
            copy_word                  <= '0;
            epoch_count                <= epoch_count + 1'b1;
            commit_set.valid           <= 1'b1;
            commit_set.zone_id         <= copy_zone_next;
            commit_set.epoch           <= epoch_count + 1'b1;
            commit_set.glb.sm1         <= sm1;
            commit_set.glb.sm2         <= sm2;
            commit_set.glb.sm_len      <= sm_len;
            commit_set.glb.eq_freeze   <= ctrl[0];
            commit_set.glb.loop_freeze <= ctrl[1];
            commit_set.glb.ta_enable   <= ctrl[2];
            commit_set.glb.srv         <= srv_fmt;
            commit_set.glb.srv_step    <= srv_step;
          end
        end
        COMMIT_COPY: begin
          if (copy_data_valid && copy_data_word == WORD_IDX_W'(ZONE_WORDS - 1)) begin
            commit_state <= COMMIT_SEND;
          end
        end
        COMMIT_SEND: begin
          if (!commit_busy) begin
            commit_state <= COMMIT_ACK;
          end
        end
        default: begin
          if (!commit_busy) begin
            commit_state <= COMMIT_IDLE;
          end
        end
      endcase
    end
  end

  assign commit_send = (commit_state == COMMIT_SEND) & ~commit_busy;

  // Track commits, resends and the active set
  assign chan_reset_rise = host_chan_reset & ~chan_reset_q;

  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      chan_reset_q   <= 1'b0;
      commit_made    <= 1'b0;
      commit_open    <= 1'b0;
      resend_pending <= 1'b0;
      active_valid_q <= 1'b0;
      active_zone_q  <= '0;
      active_epoch_q <= '0;
    end else begin
      chan_reset_q <= host_chan_reset;
      if (active_update) begin
        active_valid_q <= active_valid;
        active_zone_q  <= active_zone;
        active_epoch_q <= active_epoch;
        if (active_valid && active_epoch == commit_set.epoch) begin
          commit_open <= 1'b0;
        end
      end
      if (chan_reset_rise) begin
        active_valid_q <= 1'b0;
      end
      if (commit_start) begin
        commit_made    <= 1'b1;
        commit_open    <= 1'b1;
        resend_pending <= 1'b0;
      end else if ((apb_state == APB_WAIT) & access & is_zone_sel & host_chan_reset & ~sel_started)
      begin
        commit_made    <= 1'b1;
        commit_open    <= 1'b1;
        resend_pending <= 1'b1;
      end else if (chan_reset_rise & commit_made) begin
        commit_open    <= 1'b1;
        resend_pending <= 1'b1;
      end
    end
  end

  // Software register writes
  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      ctrl     <= '0;
      zone_sel <= '0;
      sm1      <= '0;
      sm2      <= '0;
      sm_len   <= SM_LEN_MIN;
    end else begin
      if (sel_now & commit_start) begin
        zone_sel <= zone_sel_written;
      end else if ((apb_state == APB_WAIT) & access & is_zone_sel & host_chan_reset & ~sel_started)
      begin
        zone_sel <= zone_sel_written;
      end
      if (reg_write) begin
        case (paddr)
          ADDR_CTRL: ctrl <= pstrb[0] ? pwdata[2:0] : ctrl;
          ADDR_SM1: sm1 <= merge_bytes(sm1, pwdata, pstrb);
          ADDR_SM2: sm2 <= merge_bytes(sm2, pwdata, pstrb);
          ADDR_SM_LEN: sm_len <= (pstrb[0] && !refused) ? pwdata[SM_LEN_W-1:0] : sm_len;
          default: ;
        endcase
      end
    end
  end

  // Servo format, template, steps and results
  dsg_regs_srv #(
      .result_t(srv_res_t)
  ) u_srv (
      .host_clk  (host_clk),
      .host_rst_n(host_rst_n),
      .psel      (psel),
      .penable   (penable),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .reg_write (reg_write),
      .mapped    (srv_mapped),
      .refused   (srv_refused),
      .rdata     (srv_rdata),
      .step_zone (copy_zone_next),
      .fmt       (srv_fmt),
      .step      (srv_step),
      .res_event (srv_event),
      .res_data  (srv_data),
      .srv_valid (srv_valid),
      .srv_result(srv_result)
  );

  // Count records, overruns and write sectors
  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      last_status   <= '0;
      record_count  <= '0;
      error_count   <= '0;
      overrun_count <= '0;
      wr_status_q   <= '0;
      wr_count      <= '0;
      last_readers  <= '0;
    end else begin
      if (stat_valid) begin
        last_status  <= stat;
        last_readers <= stat_rd_info;
        if (CFG.readers < 2) begin
          last_readers.amp1       <= '0;
          last_readers.primary    <= 1'b0;
          last_readers.two_reader <= 1'b0;
          last_readers.fallback   <= 1'b0;
        end
        record_count <= record_count + 1'b1;
        if (stat.error) begin
          error_count <= error_count + 1'b1;
        end
      end
      if (reg_write && paddr == ADDR_OVERRUN_COUNT) begin
        overrun_count <= {31'd0, overrun_event};
      end else if (overrun_event && overrun_count != '1) begin
        overrun_count <= overrun_count + 1'b1;
      end
      if (wr_event) begin
        wr_status_q <= wr_status;
        wr_count    <= wr_count + 1'b1;
      end
    end
  end

  // Interrupt status, a new event wins over a clear in the same clock
  logic [INT_W-1:0] int_events;
  logic [INT_W-1:0] int_clear;

  always_comb begin
    int_events = '0;
    int_events[INT_RECORD] = stat_valid;
    int_events[INT_RECORD_ERROR] = stat_valid & stat.error;
    int_events[INT_OVERRUN] = overrun_event;
    int_events[INT_WR_DONE] = wr_event;
    int_events[INT_WR_ERROR] = wr_event &
        (wr_status.underrun | wr_status.gate_drop | wr_status.bad_last | wr_status.refused);
    int_events[INT_COMMIT] = active_update & active_valid & commit_open &
        (active_epoch == commit_set.epoch);
    int_events[INT_CHAN_RESET] = chan_reset_rise;
    int_events[INT_SRV_RESULT] = srv_event;
    int_events[INT_SRV_ERROR] = srv_event & (srv_data.status != SRV_OK);
    int_clear = '0;
    if (reg_write && paddr == ADDR_INT_STATUS) begin
      int_clear = INT_W'(merge_bytes(32'd0, pwdata, pstrb));
    end
  end

  always_ff @(posedge host_clk or negedge host_rst_n) begin
    if (!host_rst_n) begin
      int_status <= '0;
      int_enable <= '0;
      irq        <= 1'b0;
    end else begin
      int_status <= (int_status & ~int_clear) | int_events;
      if (reg_write && paddr == ADDR_INT_ENABLE) begin
        int_enable <= INT_W'(merge_bytes(32'(int_enable), pwdata, pstrb));
      end
      irq <= |(int_status & int_enable);
    end
  end

`ifndef SYNTHESIS
  logic [APB_ADDR_W:0] request;
  logic                access_wait;
  assign request = {pwrite, paddr};
  assign access_wait = access & ~pready;

  apb_hold_in_access :
  assert property (@(posedge host_clk) disable iff (!host_rst_n) access_wait |=> access);

  apb_request_stable :
  assert property (@(posedge host_clk) disable iff (!host_rst_n) access_wait |=> $stable(request));

  apb_ready_in_access :
  assert property (@(posedge host_clk) disable iff (!host_rst_n) pready |-> access);

  no_write_to_copied_entry :
  assert property (
    @(posedge host_clk) disable iff (!host_rst_n)
    table_we && copy_active |-> table_addr[TABLE_ADDR_W-1-:ZONE_IDX_W] != commit_set.zone_id
  );

  no_ext_write_to_copied_entry :
  assert property (
    @(posedge host_clk) disable iff (!host_rst_n)
    ext_we && copy_active |-> ext_addr[EXT_ADDR_W-1-:ZONE_IDX_W] != commit_set.zone_id
  );

  logic sent;
  assign sent = commit_state == COMMIT_ACK;

  commit_set_held :
  assert property (@(posedge host_clk) disable iff (!host_rst_n) sent |=> $stable(commit_set));

  table_single_user :
  assert property (
    @(posedge host_clk) disable iff (!host_rst_n)
    !(copy_read && (apb_table_fetch || apb_table_write))
  );
`endif

endmodule
