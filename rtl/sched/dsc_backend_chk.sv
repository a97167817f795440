// =============================================================================
// dsc_backend_chk.sv : resolution timing against branch select
// =============================================================================

module dsc_backend_chk
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     [NumIssuePorts-1:0] iss_valid,
    input issue_t   [NumIssuePorts-1:0] iss,
    input logic     [   NumThreads-1:0] res_valid,
    input resolve_t [   NumThreads-1:0] res
);

  // Control transfers issue on I3 only
  localparam int PortBranch = 3;

  // ===========================================================================
  // Select cycle of each control transfer
  // ===========================================================================

  longint unsigned cycle_q;
  longint unsigned select_q[NumThreads][1<<RobIdWidth];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && iss_valid[PortBranch] && is_control(iss[PortBranch].uop.fu)) begin
      select_q[iss[PortBranch].thread][iss[PortBranch].rob_id] <= cycle_q;
    end
  end

  // ===========================================================================
  // Resolution
  // ===========================================================================

  // A resolution comes no earlier than ResolveMinLat cycles after its branch's select
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread
    a_resolve_min_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        res_valid[thread] |-> cycle_q - select_q[thread][res[thread].rob_id] >= 64'(ResolveMinLat))
    else $error("resolution of thread %0d earlier than the minimum latency", thread);
  end

endmodule

bind dsc_backend dsc_backend_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .iss_valid(iss_valid),
    .iss      (iss),
    .res_valid(res_valid),
    .res      (res)
);
