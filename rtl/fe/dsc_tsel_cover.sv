// =============================================================================
// dsc_tsel_cover.sv : cover points of the thread caps
// =============================================================================

module dsc_tsel_cover
  import dsc_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NumThreads-1:0][RobRowWidth-1:0] rob_cap,
    input logic [NumThreads-1:0][            6:0] sched_cap,
    input logic [NumThreads-1:0][RobRowWidth-1:0] rows_used,
    input logic [NumThreads-1:0][            6:0] sched_used
);

  logic [NumThreads-1:0][RobRowWidth-1:0] rob_cap_q;
  logic [NumThreads-1:0][            6:0] sched_cap_q;

  always_ff @(posedge clk) begin
    rob_cap_q   <= rob_cap;
    sched_cap_q <= sched_cap;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [NumThreads-1:0] rob_full;
  logic [NumThreads-1:0] sched_full;
  logic [NumThreads-1:0] rob_below;
  logic [NumThreads-1:0] sched_below;

  // A cap that changes to below the thread's occupancy, as an APB write does
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      rob_full[t]    = rob_cap[t] >= RobRowWidth'(RobCapFloor) && rows_used[t] >= rob_cap[t];
      sched_full[t]  = sched_cap[t] >= 7'(BundleWidth) && sched_used[t] >= sched_cap[t];
      rob_below[t]   = rob_cap[t] != rob_cap_q[t] && rob_cap[t] < rows_used[t];
      sched_below[t] = sched_cap[t] != sched_cap_q[t] && sched_cap[t] < sched_used[t];
    end
  end

  c_rob_cap_reached :
  cover property (|rob_full);

  c_sched_cap_reached :
  cover property (|sched_full);

  c_rob_cap_below :
  cover property (|rob_below);

  c_sched_cap_below :
  cover property (|sched_below);

endmodule

bind dsc_tsel dsc_tsel_cover u_tsel_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .rob_cap   (ctrl_if.rob_cap),
    .sched_cap (ctrl_if.sched_cap),
    .rows_used (avail_if.rows_used),
    .sched_used(avail_if.sched_used)
);
