// Detector survivor histories and soft output

module dsg_det_sova
  import dsg_pkg::*;
  import dsg_det_pkg::*;
(
    input  logic                         clk,
    input  logic                         init,
    input  logic                         step,
    input  logic [STATES-1:0][ PM_W-1:0] metric,
    input  logic [STATES-1:0]            decision,
    input  logic [STATES-1:0][REL_W-1:0] delta,
    output logic                         hard,
    output logic [ REL_W-1:0]            reliability
);

  // Share one model of this unit among all engines and keep its loops rolled, so that
  // simulator builds stay short
  // verilator no_inline_module

  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SIZE = STATES / GROUPS;

  logic             hist       [STATES] [DEPTH];
  logic [REL_W-1:0] rel        [STATES] [DEPTH];
  logic             hist_next  [STATES] [DEPTH];
  logic [REL_W-1:0] rel_next   [STATES] [DEPTH];
  logic [ PM_W-1:0] group_min_q[GROUPS];
  logic [      3:0] group_idx_q[GROUPS];
  logic [      3:0] best_q;
  logic             cand_hard_q[STATES];
  logic [REL_W-1:0] cand_rel_q [STATES];

  // Exchange survivor histories with the Hagenauer update
  always_comb begin
    /* verilator unroll_disable */
    for (int s = 0; s < STATES; s++) begin
      hist_next[s][0] = decision[s];
      rel_next[s][0]  = delta[s];
      /* verilator unroll_disable */
      for (int j = 1; j < DEPTH; j++) begin
        logic             differ;
        logic [REL_W-1:0] keep_rel;
        hist_next[s][j] = decision[s] ? hist[2*(s%8)+1][j-1] : hist[2*(s%8)][j-1];
        keep_rel = decision[s] ? rel[2*(s%8)+1][j-1] : rel[2*(s%8)][j-1];
        differ = hist[2*(s%8)+1][j-1] ^ hist[2*(s%8)][j-1];
        rel_next[s][j] = (differ && (delta[s] < keep_rel)) ? delta[s] : keep_rel;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      hist <= '{default: '0};
      rel  <= '{default: '0};
    end else if (step) begin
      hist <= hist_next;
      rel  <= rel_next;
    end
  end

  // Find the best state of each group
  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [PM_W-1:0] low_a;
      logic [PM_W-1:0] low_b;
      logic [     3:0] idx_a;
      logic [     3:0] idx_b;
      idx_a = 4'(GROUP_SIZE * g);
      idx_b = 4'(GROUP_SIZE * g + 2);
      if (metric[idx_a+1] < metric[idx_a]) begin
        idx_a = idx_a + 1;
      end
      if (metric[idx_b+1] < metric[idx_b]) begin
        idx_b = idx_b + 1;
      end
      low_a = metric[idx_a];
      low_b = metric[idx_b];
      group_min_q[g] <= (low_b < low_a) ? low_b : low_a;
      group_idx_q[g] <= (low_b < low_a) ? idx_b : idx_a;
    end
  end

  // Pick the overall best state and hold the oldest entries
  always_ff @(posedge clk) begin
    logic [PM_W-1:0] low_a;
    logic [PM_W-1:0] low_b;
    logic [     3:0] idx_a;
    logic [     3:0] idx_b;
    idx_a = (group_min_q[1] < group_min_q[0]) ? group_idx_q[1] : group_idx_q[0];
    low_a = (group_min_q[1] < group_min_q[0]) ? group_min_q[1] : group_min_q[0];
    idx_b = (group_min_q[3] < group_min_q[2]) ? group_idx_q[3] : group_idx_q[2];
    low_b = (group_min_q[3] < group_min_q[2]) ? group_min_q[3] : group_min_q[2];
    best_q <= (low_b < low_a) ? idx_b : idx_a;
    for (int s = 0; s < STATES; s++) begin
      cand_hard_q[s] <= hist[s][DEPTH-1];
      cand_rel_q[s]  <= rel[s][DEPTH-1];
    end
  end

  assign hard = cand_hard_q[best_q];
  assign reliability = cand_rel_q[best_q];

endmodule
