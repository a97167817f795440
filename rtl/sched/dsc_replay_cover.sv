// =============================================================================
// dsc_replay_cover.sv : cover points of the resolution filter and demotion
// =============================================================================

module dsc_replay_cover
  import dsc_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic     [NumThreads-1:0] res_valid,
    input resolve_t [NumThreads-1:0] res,
    input poison_t                   cancel,
    input logic     [NumThreads-1:0] demote
);

  logic [NumThreads-1:0] cancelled;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      cancelled[t] = res_valid[t] && |(res[t].poison & cancel);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A conforming neighborhood reports no resolution in the cycle that cancels
  // its branch, so only the unit testbench reaches this point
  c_resolve_cancel :
  cover property (|cancelled);

  c_demotion :
  cover property (|demote);

endmodule

bind dsc_replay dsc_replay_cover u_replay_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .res_valid(res_valid),
    .res      (res),
    .cancel   (poison_if.cancel),
    .demote   (poison_if.demote)
);
