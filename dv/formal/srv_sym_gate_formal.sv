// Proof harness for the delayed gate of the servo symbol stage

module srv_sym_gate_formal
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
(
    input logic                                          clk,
    input logic                                          gate_in,
    input logic                                          host_reset_in,
    input logic                                          set_valid_in,
    input logic                                          acq_idle_in,
    input logic                                          wr_idle_in,
    input logic                                          busy_in,
    input dsg_srv_fmt_t                                  fmt_in,
    input logic         [     SRV_STEP_W-1:0]            step_in,
    input logic         [DSG_SMALL.lanes-1:0][SMP_W-1:0] sample_in
);

  // Reset in the first clock only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Gate synchronizer, its first stage free
  logic srv_gate = 1'b0;

  always_ff @(posedge clk) begin
    srv_gate <= gate_in;
  end

  // Unit
  logic            srv_hold;
  logic            srv_idle;
  logic            res_send;
  dsg_srv_result_t res;

  dsg_srv #(
      .CFG(DSG_SMALL)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .fmt          (fmt_in),
      .step         (step_in),
      .set_valid    (set_valid_in),
      .srv_gate     (srv_gate),
      .host_in_reset(host_reset_in),
      .acq_idle     (acq_idle_in),
      .wr_idle      (wr_idle_in),
      .dfe_sample   (sample_in),
      .dfe_valid    (1'b1),
      .srv_hold     (srv_hold),
      .srv_idle     (srv_idle),
      .res_send     (res_send),
      .res          (res),
      .res_busy     (busy_in)
  );

  // Follow the symbol stage's view of the delayed gate, as the unit's own
  // concurrent assertion does, because the proof reads no concurrent SVA
  logic cleared;
  logic phased;
  logic fallen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared <= 1'b0;
      phased  <= 1'b0;
      fallen  <= 1'b0;
    end else if (dut.start_q) begin
      cleared <= 1'b1;
      phased  <= 1'b0;
      fallen  <= 1'b0;
    end else begin
      if (dut.sym_start) begin
        phased <= 1'b1;
      end
      if ((dut.sym_start || phased) && !dut.dly_gate) begin
        fallen <= 1'b1;
      end
    end
  end

  // Check the gate rule and reach its cases
  always_comb begin
    if (rst_n) begin
      if (!dut.start_q && (!cleared || fallen)) begin
        assert (!dut.dly_gate);
      end
      cover (fallen && dut.start_q);
      cover (dut.sym_start && dut.dly_gate);
    end
  end

  // The rule is not inductive on its own. The checks below state how the
  // gate bits of the delay line, the window results in flight and the symbol
  // stage follow the unit's state, and each is proved with the rule.
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_RUN = 2'd1;
  localparam logic [1:0] STATE_UNUSED = 2'd3;
  localparam int unsigned GATES = SRV_DELAY + 2;
  localparam int unsigned HEAD_LAST = SRV_DELAY + 1;
  localparam int unsigned ITEMS = 4 + SRV_CORDIC_ITERS + 2;
  localparam int unsigned PRE_ITEMS = ITEMS + 3;
  localparam int unsigned OPEN_LEAD = SRV_DELAY - 1;

  // Collect the gate bits from the line's input to the delayed gate
  logic [GATES-1:0] gates;

  always_comb begin
    gates[0] = dut.u_nco.in_gate;
    for (int stage = 0; stage < SRV_DELAY; stage++) begin
      gates[stage+1] = dut.u_nco.line[stage].gate;
    end
    gates[GATES-1] = dut.dly_gate;
  end

  // Collect the window results from the DFT input to the CORDIC output,
  // item k being k clocks past its window's close
  logic         [ITEMS:1] item;
  dsg_srv_tag_e [ITEMS:1] item_tag;

  always_comb begin
    item[1]     = dut.u_dft.table_close;
    item_tag[1] = dut.u_dft.table_tag;
    item[2]     = dut.u_dft.prod_close;
    item_tag[2] = dut.u_dft.prod_tag;
    item[3]     = dut.u_dft.group_close;
    item_tag[3] = dut.u_dft.group_tag;
    item[4]     = dut.dft_done;
    item_tag[4] = dut.dft_tag;
    for (int stage = 0; stage <= SRV_CORDIC_ITERS; stage++) begin
      item[stage+5]     = dut.u_cordic.stage[stage].valid;
      item_tag[stage+5] = dut.u_cordic.stage[stage].tag;
    end
    item[ITEMS]     = dut.cordic_valid;
    item_tag[ITEMS] = dut.cordic_tag;
  end

  // Follow the preamble result on to the start of the symbol path
  logic [PRE_ITEMS:1] pre_item;

  always_comb begin
    for (int k = 1; k <= ITEMS; k++) begin
      pre_item[k] = item[k] && (item_tag[k] == SRV_TAG_PRE);
    end
    pre_item[ITEMS+1] = dut.beta_new;
    pre_item[ITEMS+2] = dut.offset_new;
    pre_item[ITEMS+3] = dut.sym_start;
  end

  // Check the symbol stage's pipeline, empty until the symbol path starts
  logic sym_empty;

  assign sym_empty = !dut.u_sym.tpl_live && !dut.u_sym.prod_live && !dut.u_sym.tree_live &&
      !dut.u_sym.done_valid && !dut.u_sym.dec_valid && !dut.u_sym.cand_valid &&
      !dut.u_sym.hit && !dut.u_sym.last_place && !dut.u_sym.searched &&
      !dut.u_sym.sam_found && !dut.u_sym.sam_missed;

  always_comb begin
    if (rst_n) begin
      assert (phased == dut.u_sym.phased);
      assert (fallen == dut.u_sym.fallen);
      assert (dut.u_sym.phased || sym_empty);
      assert (!dut.u_sym.sam_found || dut.u_sym.searched);
      assert (!dut.u_sym.sam_missed || dut.u_sym.searched);
      assert (!phased || dut.start_q || (dut.lead == '0));
    end
  end

  // Check the wedge state, the hold and the clocks since the gate was taken
  always_comb begin
    if (rst_n) begin
      assert (dut.state != STATE_UNUSED);
      assert (!dut.srv_hold || (dut.state != STATE_IDLE));
      assert (dut.srv_hold == gates[0]);
      assert (dut.u_nco.pre_gate == gates[1]);
      assert (dut.lead <= HEAD_LAST);
      assert (!dut.start_q || (dut.lead == HEAD_LAST));
      assert (!dut.start_q || !dut.u_dft.opened);
      assert (!dut.u_dft.opened || (dut.lead <= OPEN_LEAD));
    end
  end

  // Check the gate bits of the line. While lead is not zero, the first gate
  // bit of the wedge sits at HEAD_LAST - lead, the bit ahead of it is low,
  // and the wedge's own bits fall at most once.
  always_comb begin
    if (rst_n) begin
      for (int level = 1; level <= HEAD_LAST; level++) begin
        if (dut.lead == level) begin
          assert (!gates[HEAD_LAST+1-level]);
        end
      end
      for (int bit_index = 0; bit_index < GATES - 1; bit_index++) begin
        if ((int'(dut.lead) + bit_index) < HEAD_LAST) begin
          assert (!gates[bit_index] || gates[bit_index+1]);
        end
      end
      if (dut.fell_q || (!dut.start_q && (!cleared || fallen))) begin
        assert (gates == '0);
      end
      assert (!dut.dropping || dut.fell_q);
    end
  end

  // Check the window results in flight. Each belongs to the running wedge,
  // the preamble result is the only one of its kind and leads the bursts,
  // and no end event can come while a result is still short of the CORDIC
  // output.
  always_comb begin
    if (rst_n) begin
      assert ((dut.u_burst.win_tag >= SRV_TAG_BURST_A) && (dut.u_burst.win_tag <= SRV_TAG_BURST_D));
      if (dut.u_burst.win_arm) begin
        assert (dut.u_sym.phased && dut.u_sym.searched);
        assert (!dut.u_sym.sam_found && !dut.u_sym.sam_missed);
      end
      if (dut.start_q) begin
        assert (item == '0);
        assert (pre_item == '0);
      end
      if (dut.on_preamble) begin
        assert (pre_item == '0);
        assert (dut.start_q || !dut.u_sym.phased);
      end
      assert ((pre_item & (pre_item - 1'b1)) == '0);
      for (int k = 1; k <= ITEMS; k++) begin
        if (item[k]) begin
          assert (dut.state == STATE_RUN);
          if (item_tag[k] != SRV_TAG_PRE) begin
            assert (dut.u_sym.phased && dut.u_sym.searched);
            assert (!dut.u_sym.sam_found && !dut.u_sym.sam_missed);
            assert (!dut.dropping || (int'(dut.drop_count) < k));
          end
          if (item_tag[k] == SRV_TAG_BURST_D) begin
            assert (!dut.u_burst.win_arm && !dut.on_preamble);
            for (int younger = 1; younger < k; younger++) begin
              assert (!item[younger]);
            end
          end
        end
      end
      for (int k = 1; k <= PRE_ITEMS; k++) begin
        if (pre_item[k]) begin
          assert (dut.state == STATE_RUN);
          assert (gates[k+1]);
          assert (int'(dut.lead) + k <= OPEN_LEAD);
          assert (!dut.u_sym.phased);
        end
      end
    end
  end

endmodule
