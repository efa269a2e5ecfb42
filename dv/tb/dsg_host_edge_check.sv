// Host-clock edge check

module dsg_host_edge_check
  import dsg_pkg::*;
  import dsg_srv_pkg::*;
#(
    parameter string NAME = "dsg_host_edge_check"
) (
    input logic host_clk,
    input logic host_rst_n,
    input logic rst_n,

    // APB inputs, which the read data and PREADY may follow without a clock
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,

    // Host-domain outputs
    input logic                         pready,
    input logic            [      31:0] prdata,
    input logic                         pslverr,
    input logic                         m_axis_tvalid,
    input logic            [AXIS_W-1:0] m_axis_tdata,
    input logic                         m_axis_tlast,
    input logic                         s_axis_tready,
    input logic                         irq,
    input logic                         srv_valid,
    input dsg_srv_result_t              srv_result,

    // Host end of the crossing resets
    input logic host_xing_rst_n,

    output int unsigned errors
);

  time         last_edge = 0;
  time         reset_fell = 0;
  bit          armed = 1'b0;
  int unsigned error_count = 0;
  int unsigned checked = 0;
  int unsigned resets_followed = 0;

  // Host clock edges since a channel reset alone fell, 1 at the first (E1), and the state at the
  // fall
  int          fall_edges = -1;
  time         fall_at = 0;
  bit          fall_on_edge = 1'b0;
  bit          open_at_fall = 1'b0;

  // Changes still to be judged, and the times at which the APB inputs moved
  string       pending_signal      [$];
  time         pending_at          [$];
  bit          pending_apb         [$];
  time         apb_moved           [$];

  assign errors = error_count;

  // Keep a change seen while the host side is out of reset
  function automatic void note(input string signal, input bit follows_apb);
    if (!armed || !host_rst_n) return;
    pending_signal.push_back(signal);
    pending_at.push_back($time);
    pending_apb.push_back(follows_apb);
  endfunction

  // Judge the changes made before the given time against the last host clock edge. A change
  // made in the time step of an edge can be seen before that edge's own process runs, so every
  // change is judged only from a later time step.
  function automatic void judge_before(input time limit);
    string signal;
    time   at;
    bit    follows_apb;
    bit    apb_then;
    while (pending_at.size() != 0 && pending_at[0] < limit) begin
      signal      = pending_signal.pop_front();
      at          = pending_at.pop_front();
      follows_apb = pending_apb.pop_front();
      apb_then    = 1'b0;
      foreach (apb_moved[i]) if (apb_moved[i] == at) apb_then = 1'b1;
      checked++;
      if (at != last_edge && at != reset_fell && !(follows_apb && apb_then)) begin
        error_count++;
        if (error_count <= 50)
          $display(
              "%s: ERROR %s changed at %0t, %0t after the host clock edge at %0t",
              NAME,
              signal,
              at,
              at - last_edge,
              last_edge
          );
      end
    end
  endfunction

  // Report a broken rule of the reset bridge
  function automatic void broken(input string why);
    error_count++;
    $display("%s: ERROR %s, channel reset fell at %0t", NAME, why, fall_at);
  endfunction

  // Follow a channel reset alone over the host clock edges after its fall. The values sampled at
  // an edge are those after the edge before it, so the host end of the crossings must be out of
  // reset when sampled at E2 and in reset, with s_axis_tready low, when sampled at E3. A fall in
  // the time step of an edge is followed from the next edge, and only its second rule is checked,
  // because either edge may count as E1.
  function automatic void follow_reset();
    if (fall_edges < 0) return;
    if ($time == fall_at) begin
      fall_on_edge = 1'b1;
      return;
    end
    fall_edges++;
    if (fall_edges == 2 && open_at_fall && !fall_on_edge && !host_xing_rst_n)
      broken("host_xing_rst_n low before the second host clock edge");
    if (fall_edges == 3) begin
      if (host_xing_rst_n) broken("host_xing_rst_n high after the second host clock edge");
      if (s_axis_tready) broken("s_axis_tready high after the second host clock edge");
      resets_followed++;
      fall_edges = -1;
    end
  endfunction

  always @(negedge rst_n) begin
    fall_at      = $time;
    fall_on_edge = last_edge == $time;
    open_at_fall = host_xing_rst_n;
    fall_edges   = host_rst_n ? 0 : -1;
  end

  // Judge at each host clock edge, then move the edge on
  always @(posedge host_clk) begin
    judge_before($time);
    if (host_rst_n) follow_reset();
    last_edge = $time;
    armed     = 1'b1;
    while (apb_moved.size() != 0 && apb_moved[0] < last_edge) void'(apb_moved.pop_front());
  end

  always @(negedge host_rst_n) begin
    reset_fell = $time;
    fall_edges = -1;
  end

  always @(psel or penable or pwrite or paddr or pwdata or pstrb or pprot) begin
    apb_moved.push_back($time);
  end

  // Watch every host-domain output and the crossing reset
  always @(pready) note("pready", 1'b1);
  always @(prdata) note("prdata", 1'b1);
  always @(pslverr) note("pslverr", 1'b1);
  always @(m_axis_tvalid) note("m_axis_tvalid", 1'b0);
  always @(m_axis_tdata) note("m_axis_tdata", 1'b0);
  always @(m_axis_tlast) note("m_axis_tlast", 1'b0);
  always @(s_axis_tready) note("s_axis_tready", 1'b0);
  always @(irq) note("irq", 1'b0);
  always @(srv_valid) note("srv_valid", 1'b0);
  always @(srv_result) note("srv_result", 1'b0);
  always @(host_xing_rst_n) note("host_xing_rst_n", 1'b0);

  // Judge what the last edge left and report
  final begin
    judge_before($time + 1);
    $display("%s: %0d host-domain changes and %0d channel resets checked, %0d errors", NAME,
             checked, resets_followed, error_count);
  end

endmodule
