// Two-reader zone words

module dsg_regs_ext
  import dsg_pkg::*;
#(
    parameter  dsg_cfg_t    CFG        = DSG_LARGE,
    localparam int unsigned EXT_IDX_W  = $clog2(ZONE_EXT_WORDS),
    localparam int unsigned EXT_ADDR_W = ZONE_IDX_W + EXT_IDX_W
) (
    input  logic                       host_clk,
    input  logic                       host_rst_n,
    input  logic                       en,
    input  logic                       we,
    input  logic      [EXT_ADDR_W-1:0] addr,
    input  logic      [          31:0] pwdata,
    input  logic      [           3:0] pstrb,
    output logic      [          31:0] rdata,
    input  logic                       copy_take,
    input  logic      [ EXT_IDX_W-1:0] copy_word,
    input  dsg_zone_t                  zone_in,
    output dsg_zone_t                  zone_out
);

  localparam int unsigned TABLE_DEPTH = ZONES * ZONE_EXT_WORDS;

  // Defined bits of each word, from word 16
  function automatic logic [31:0] word_mask(input logic [EXT_IDX_W-1:0] word);
    case (word)
      3'd0: return 32'hFFFF_FFFF;
      3'd3: return 32'hFFFF_3FFF;
      3'd7: return 32'hFFFF_03FF;
      default: return 32'h3FFF_FFFF;
    endcase
  endfunction

  // Place one word into the zone set
  function automatic dsg_zone_t apply_word(input dsg_zone_t zone, input logic [EXT_IDX_W-1:0] word,
                                           input logic [31:0] data);
    dsg_zone_t next;
    next = zone;
    case (word)
      3'd0: begin
        next.comb_tap_pri[0] = data[9:0];
        next.comb_tap_pri[1] = data[19:10];
        next.comb_tap_pri[2] = data[29:20];
        next.two_reader      = data[30];
        next.primary         = data[31];
      end
      3'd1: begin
        next.comb_tap_pri[3] = data[9:0];
        next.comb_tap_pri[4] = data[19:10];
        next.comb_tap_pri[5] = data[29:20];
      end
      3'd2: begin
        next.comb_tap_pri[6] = data[9:0];
        next.comb_tap_pri[7] = data[19:10];
        next.comb_tap_pri[8] = data[29:20];
      end
      3'd3: begin
        next.comb_tap_pri[9] = data[9:0];
        next.rd_delay        = data[13:10];
        next.sec_agc_shift   = data[19:16];
        next.sec_ofs_shift   = data[23:20];
        next.sec_amp_target  = data[31:24];
      end
      3'd4: begin
        next.comb_tap_sec[0] = data[9:0];
        next.comb_tap_sec[1] = data[19:10];
        next.comb_tap_sec[2] = data[29:20];
      end
      3'd5: begin
        next.comb_tap_sec[3] = data[9:0];
        next.comb_tap_sec[4] = data[19:10];
        next.comb_tap_sec[5] = data[29:20];
      end
      3'd6: begin
        next.comb_tap_sec[6] = data[9:0];
        next.comb_tap_sec[7] = data[19:10];
        next.comb_tap_sec[8] = data[29:20];
      end
      default: begin
        next.comb_tap_sec[9] = data[9:0];
        next.sec_gain_init   = data[23:16];
        next.sec_asym_a      = data[31:24];
      end
    endcase
    return next;
  endfunction

  if (CFG.readers > 1) begin : g_table
    logic [31:0] merged;

    // Merge the written bytes into the word fetched one clock before
    always_comb begin
      for (int b = 0; b < 4; b++) begin
        merged[8*b+:8] = pstrb[b] ? pwdata[8*b+:8] : rdata[8*b+:8];
      end
    end

    dsg_ram_1rw #(
        .WIDTH(32),
        .DEPTH(TABLE_DEPTH)
    ) u_table (
        .clk  (host_clk),
        .rst_n(host_rst_n),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(merged & word_mask(addr[EXT_IDX_W-1:0])),
        .rdata(rdata)
    );

    assign zone_out = copy_take ? apply_word(zone_in, copy_word, rdata) : zone_in;
  end else begin : g_none
    // One reader: nothing stored, words read as 0
    logic unused_inputs;
    assign unused_inputs = ^{host_clk, host_rst_n, en, we, addr, pwdata, pstrb, copy_take, copy_word};
    assign rdata = '0;
    assign zone_out = zone_in;
  end

`ifndef SYNTHESIS
  write_with_enable :
  assert property (@(posedge host_clk) disable iff (!host_rst_n) we |-> en);
`endif

endmodule
