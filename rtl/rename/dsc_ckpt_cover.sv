// =============================================================================
// dsc_ckpt_cover.sv : cover point of a resolution during a walk
// =============================================================================

module dsc_ckpt_cover
  import dsc_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic     [NumThreads-1:0] res_valid,
    input resolve_t [NumThreads-1:0] res,
    input logic                      walk_active,
    input thread_t                   walk_thread
);

  logic [NumThreads-1:0] during_walk;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      during_walk[t] = res_valid[t] && res[t].mispredict && walk_active && walk_thread == thread_t'(t);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); c_resolve_walk :
  cover property (|during_walk);

endmodule

bind dsc_ckpt dsc_ckpt_cover u_ckpt_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .res_valid  (resolve.valid),
    .res        (resolve.res),
    .walk_active(walk_active),
    .walk_thread(walk_thread)
);
